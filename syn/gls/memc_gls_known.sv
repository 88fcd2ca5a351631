// Checks that the control outputs of a gate-level unit are known once its reset is released.
module memc_gls_known;

  // AFTER RESET
  // Two clocks after the release the asynchronous resets have settled. From
  // then on a valid or ready that is x means a flop without a reset value
  // reaches control.
  int unsigned checked = 0;

  initial begin
    @(posedge `GLS_RESET);
    repeat (2) @(posedge `GLS_CLOCK);
    forever begin
      @(negedge `GLS_CLOCK);
      if ($isunknown(`GLS_CONTROL)) $error("control output unknown after reset: %b", `GLS_CONTROL);
      checked++;
    end
  end

  final $display("METRIC: gls control checks %0d", checked);

endmodule
