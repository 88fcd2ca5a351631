// film_e_ok_q is read only by the plan in FilmHold, which is entered through
// the load in FilmLook.
bind memc_seq_output memc_proof_load proof_m0311 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (!film_drop && film_state_q == FilmLook && phase_valid && film_mode && pair_ready
                    && !cand_valid_q),
    .next_value(32'(pair_e_ok)),
    .value     (32'(film_e_ok_q)),
    .read      (film_state_q == FilmHold),
    .by        (1'b0)
);
