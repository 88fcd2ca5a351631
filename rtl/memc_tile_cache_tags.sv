// Way state of the tile cache: tags, fill state, use counts and LRU ranks.
module memc_tile_cache_tags
  import memc_pkg::*;
#(
    parameter int unsigned Ways = 8,
    parameter int unsigned Sets = MemcCfg.CacheSets,
    parameter int unsigned Lookahead = MemcCfg.CacheLookahead,
    parameter int unsigned TagWidth = 12,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayWidth = $clog2(Ways)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // new pass, every way empty
    // LOOKUP
    input logic look_valid,
    output logic look_commit,
    input logic [1:0][SetWidth-1:0] look_set,  // [column]
    input logic [1:0][SetWidth-1:0] next_set,  // head after a commit
    input logic [1:0][1:0][TagWidth-1:0] look_tag,  // [column][row]
    input logic [1:0][1:0][TagWidth-1:0] next_tag,
    input logic look_two_cols,
    input logic look_two_rows,
    input logic desc_ready,
    input logic miss_room,  // issue queue takes four misses
    output logic [1:0][1:0][WayWidth-1:0] look_way,
    output logic [1:0][1:0] look_miss,
    // RELEASE
    input logic release_valid,
    input logic [1:0][SetWidth-1:0] release_set,
    input logic [1:0][1:0][WayWidth-1:0] release_way,
    input logic [1:0][1:0] release_used,
    // FILL STATE
    input logic query_valid,
    input logic query_load,  // head descriptor replaced
    input logic query_queued,  // new head from the queue, else the look-up
    input logic [1:0][SetWidth-1:0] query_set,
    input logic [1:0][1:0][WayWidth-1:0] query_way,
    input logic [1:0][SetWidth-1:0] queue_set,
    input logic [1:0][1:0][WayWidth-1:0] queue_way,
    output logic [1:0][1:0] query_filled,
    input logic fill_done,
    input logic [SetWidth-1:0] fill_set,
    input logic [WayWidth-1:0] fill_way
);

  // A way is referenced at most once per block, by the blocks in the
  // descriptor FIFO and the one being read.
  localparam int unsigned UseWidth = $clog2(Lookahead + 2);
  localparam logic [UseWidth-1:0] UseMax = UseWidth'(Lookahead + 1);
  localparam logic [WayWidth-1:0] Newest = WayWidth'(Ways - 1);

  typedef logic [Ways-1:0][UseWidth-1:0] set_use_t;
  typedef logic [Ways-1:0][WayWidth-1:0] set_rank_t;
  typedef logic [Ways-1:0][TagWidth-1:0] set_tag_t;
  typedef logic [UseWidth-1:0] use_t;

  // Count steps as bit flips, not adders. Synthesis shares one adder between
  // the two steps of a count and puts its carry chain behind the commit.
  function automatic use_t count_up(input use_t value);
    use_t low;
    for (int i = 0; i < UseWidth; i++) begin
      low = use_t'((1 << i) - 1);
      count_up[i] = value[i] ^ ((value & low) == low);
    end
  endfunction

  function automatic use_t count_down(input use_t value);
    use_t low;
    for (int i = 0; i < UseWidth; i++) begin
      low = use_t'((1 << i) - 1);
      count_down[i] = value[i] ^ ((value & low) == '0);
    end
  endfunction

  typedef struct packed {
    logic [Ways-1:0] valid;
    logic [Ways-1:0] filled;
    set_use_t        uses;
    set_rank_t       rank;
    set_tag_t        tag;
  } row_t;

  typedef struct packed {
    logic [1:0][SetWidth-1:0]      set;
    logic [1:0][Ways-1:0]          alloc;
    logic [1:0][Ways-1:0]          touch;
    set_rank_t [1:0]               rank;
    logic [1:0][1:0]               miss;
    logic [1:0][1:0][WayWidth-1:0] way;
    logic [1:0][1:0][TagWidth-1:0] tag;
  } commit_t;

  // A commit waiting in the write-back registers, folded into a row read.
  function automatic row_t fold(input row_t row, input logic [SetWidth-1:0] set,
                                input logic pending, input commit_t wb);
    fold = row;
    for (int j = 0; j < 2; j++) begin
      if (pending && (wb.set[j] == set)) begin
        fold.valid  = fold.valid | wb.alloc[j];
        fold.filled = fold.filled & ~wb.alloc[j];
        fold.rank   = wb.rank[j];
        for (int m = 0; m < 2; m++) begin
          if (wb.miss[j][m]) fold.tag[wb.way[j][m]] = wb.tag[j][m];
        end
        for (int w = 0; w < Ways; w++) begin
          if (wb.touch[j][w]) fold.uses[w] = count_up(row.uses[w]);
        end
      end
    end
  endfunction

  logic      [Ways-1:0]                         valid_q                    [Sets];
  logic      [Ways-1:0]                         filled_q                   [Sets];
  set_use_t                                     use_q                      [Sets];
  set_rank_t                                    rank_q                     [Sets];
  set_tag_t                                     tag_q                      [Sets];

  // Way state of the head's two sets, loaded the cycle before the look-up
  // with this cycle's updates applied. The tag compares and idle ways are
  // loaded with it.
  row_t      [     1:0]                         row_q;
  row_t      [     1:0]                         row_d;
  logic      [     1:0][     1:0][    Ways-1:0] hit_q;
  logic      [     1:0][     1:0][    Ways-1:0] hit_d;
  logic      [     1:0][Ways-1:0]               idle_q;
  logic      [     1:0][Ways-1:0]               idle_d;
  logic                                         row_keep;

  // LOOKUP PER COLUMN
  logic      [     1:0]                         column_ok;
  logic      [     1:0][Ways-1:0]               touch;
  logic      [     1:0][Ways-1:0]               alloc;
  set_rank_t [     1:0]                         next_rank;
  logic      [     1:0][     1:0][UseWidth-1:0] chosen_use;  // checks only
  logic      [     1:0][     1:0]               chosen_valid;
  logic      [     1:0][     1:0]               chosen_filled;

  for (genvar c = 0; c < 2; c++) begin : g_column
    logic      [    Ways-1:0]               set_valid;
    logic      [    Ways-1:0]               set_filled;
    set_use_t                               set_use;
    set_rank_t                              set_rank;
    logic      [         1:0]               used;
    logic      [         1:0][    Ways-1:0] hit_mask;
    logic      [         1:0]               hit;
    logic      [         1:0][WayWidth-1:0] hit_way;
    logic      [    Ways-1:0]               free;
    logic      [    Ways-1:0]               free_by_rank;
    logic                                   first_found;
    logic                                   second_found;
    logic      [WayWidth-1:0]               first_rank;
    logic      [WayWidth-1:0]               second_rank;
    logic      [WayWidth-1:0]               first_way;
    logic      [WayWidth-1:0]               second_way;
    logic      [         1:0][WayWidth-1:0] way_sel;
    logic      [WayWidth-1:0]               old_rank;

    assign set_valid  = row_q[c].valid;
    assign set_filled = row_q[c].filled;
    assign set_use    = row_q[c].uses;
    assign set_rank   = row_q[c].rank;

    assign used[0]    = (c == 0) || look_two_cols;
    assign used[1]    = used[0] && look_two_rows;

    // Hits, and idle ways not hit by this block
    always_comb begin
      for (int r = 0; r < 2; r++) begin
        hit_way[r] = '0;
        for (int w = 0; w < Ways; w++) begin
          hit_mask[r][w] = hit_q[c][r][w];
          if (hit_mask[r][w]) hit_way[r] = hit_way[r] | WayWidth'(w);
        end
        hit[r] = |hit_mask[r];
      end
      for (int w = 0; w < Ways; w++) begin
        free[w] = idle_q[c][w] && !(used[0] && hit_mask[0][w]) && !(used[1] && hit_mask[1][w]);
      end
    end

    // Two oldest idle ways
    always_comb begin
      free_by_rank = '0;
      for (int w = 0; w < Ways; w++) begin
        if (free[w]) free_by_rank[set_rank[w]] = 1'b1;
      end
      first_found  = 1'b0;
      second_found = 1'b0;
      first_rank   = '0;
      second_rank  = '0;
      for (int k = 0; k < Ways; k++) begin
        if (free_by_rank[k]) begin
          if (!first_found) begin
            first_found = 1'b1;
            first_rank  = WayWidth'(k);
          end else if (!second_found) begin
            second_found = 1'b1;
            second_rank  = WayWidth'(k);
          end
        end
      end
      first_way  = '0;
      second_way = '0;
      for (int w = 0; w < Ways; w++) begin
        if (set_rank[w] == first_rank) first_way = first_way | WayWidth'(w);
        if (set_rank[w] == second_rank) second_way = second_way | WayWidth'(w);
      end
    end

    // Way per tile row
    assign look_miss[c][0] = used[0] && !hit[0];
    assign look_miss[c][1] = used[1] && !hit[1];
    assign way_sel[0] = hit[0] ? hit_way[0] : first_way;
    assign way_sel[1] = hit[1] ? hit_way[1] : (look_miss[c][0] ? second_way : first_way);
    assign look_way[c] = way_sel;

    always_comb begin
      case ({
        look_miss[c][1], look_miss[c][0]
      })
        2'b00:   column_ok[c] = 1'b1;
        2'b11:   column_ok[c] = second_found;
        default: column_ok[c] = first_found;
      endcase
    end

    // Touched ways become the newest, row 1 after row 0
    always_comb begin
      next_rank[c] = set_rank;
      old_rank     = '0;
      touch[c]     = '0;
      alloc[c]     = '0;
      for (int r = 0; r < 2; r++) begin
        if (used[r]) begin
          old_rank = next_rank[c][way_sel[r]];
          for (int w = 0; w < Ways; w++) begin
            if (next_rank[c][w] > old_rank) next_rank[c][w] = next_rank[c][w] - 1'b1;
          end
          next_rank[c][way_sel[r]] = Newest;
          touch[c][way_sel[r]] = 1'b1;
          if (look_miss[c][r]) alloc[c][way_sel[r]] = 1'b1;
        end
      end
    end

    for (genvar r = 0; r < 2; r++) begin : g_row
      assign chosen_use[c][r]    = set_use[way_sel[r]];
      assign chosen_valid[c][r]  = set_valid[way_sel[r]];
      assign chosen_filled[c][r] = set_filled[way_sel[r]];
    end
  end

  assign look_commit = look_valid && desc_ready && (&column_ok) && (miss_room || !(|look_miss));

  // WRITE-BACK
  // Commits reach the way state a cycle later, from registers, so that the
  // commit does not fan out over every set. Reads of the way state fold the
  // waiting commit in.
  logic    wb_valid;
  commit_t wb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_valid <= 1'b0;
    else wb_valid <= look_commit;
  end

  always_ff @(posedge clk) begin
    wb_q.set   <= look_set;
    wb_q.alloc <= alloc;
    wb_q.touch <= touch;
    wb_q.rank  <= next_rank;
    wb_q.miss  <= look_miss;
    wb_q.way   <= look_way;
    wb_q.tag   <= look_tag;
  end

  // RELEASE MASKS
  logic [1:0][Ways-1:0] release_mask;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      release_mask[c] = '0;
      for (int r = 0; r < 2; r++) begin
        if (release_used[c][r]) release_mask[c][release_way[c][r]] = 1'b1;
      end
    end
  end

  // USE COUNT STEPS
  logic [Ways-1:0] use_up  [Sets];
  logic [Ways-1:0] use_down[Sets];

  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      use_up[s]   = '0;
      use_down[s] = '0;
      for (int c = 0; c < 2; c++) begin
        if (wb_valid && (wb_q.set[c] == SetWidth'(s))) use_up[s] = use_up[s] | wb_q.touch[c];
        if (release_valid && (release_set[c] == SetWidth'(s))) begin
          use_down[s] = use_down[s] | release_mask[c];
        end
      end
    end
  end

  // ROW REGISTERS
  // Both candidates for the next look-up take the updates of this cycle: the
  // head's own rows when it stays, the rows of the next head when it moves on.
  // The commit of the head only selects between them, so the rows of the next
  // head take the head's updates whenever it is valid.
  assign row_keep = look_valid && !look_commit;

  for (genvar c = 0; c < 2; c++) begin : g_row
    row_t [1:0]                             base;
    logic [1:0][SetWidth-1:0]               base_set;
    logic [1:0][         1:0][TagWidth-1:0] probe;
    row_t [1:0]                             stepped;
    logic [1:0][         1:0][    Ways-1:0] hit;
    logic [1:0][    Ways-1:0]               idle;

    assign base[0] = row_q[c];
    assign base_set[0] = look_set[c];
    assign probe[0] = look_tag[c];
    assign base[1] = fold(
        '{
            valid: valid_q[next_set[c]],
            filled: filled_q[next_set[c]],
            uses: use_q[next_set[c]],
            rank: rank_q[next_set[c]],
            tag: tag_q[next_set[c]]
        },
        next_set[c],
        wb_valid,
        wb_q
    );
    assign base_set[1] = next_set[c];
    assign probe[1] = next_tag[c];

    for (genvar k = 0; k < 2; k++) begin : g_step
      logic [Ways-1:0]           up;
      logic [Ways-1:0]           down;
      logic [     1:0][Ways-1:0] same;

      always_comb begin
        stepped[k] = base[k];
        up = '0;
        down = '0;
        for (int r = 0; r < 2; r++) begin
          for (int w = 0; w < Ways; w++) same[r][w] = (base[k].tag[w] == probe[k][r]);
        end
        for (int j = 0; j < 2; j++) begin
          if ((k == 1) && look_valid && (look_set[j] == base_set[k])) begin
            stepped[k].valid  = stepped[k].valid | alloc[j];
            stepped[k].filled = stepped[k].filled & ~alloc[j];
            stepped[k].rank   = next_rank[j];
            for (int m = 0; m < 2; m++) begin
              if (look_miss[j][m]) begin
                stepped[k].tag[look_way[j][m]] = look_tag[j][m];
                for (int r = 0; r < 2; r++)
                same[r][look_way[j][m]] = (look_tag[j][m] == probe[k][r]);
              end
            end
            up = up | touch[j];
          end
          if (release_valid && (release_set[j] == base_set[k])) down = down | release_mask[j];
        end
        if (fill_done && (fill_set == base_set[k])) stepped[k].filled[fill_way] = 1'b1;
        if (clear) begin
          stepped[k].valid  = '0;
          stepped[k].filled = '0;
        end
        for (int w = 0; w < Ways; w++) begin
          if (up[w] && !down[w]) begin
            stepped[k].uses[w] = count_up(base[k].uses[w]);
            idle[k][w] = 1'b0;
          end else if (down[w] && !up[w]) begin
            stepped[k].uses[w] = count_down(base[k].uses[w]);
            idle[k][w] = (base[k].uses[w] == UseWidth'(1));
          end else begin
            idle[k][w] = (base[k].uses[w] == '0);
          end
        end
        for (int r = 0; r < 2; r++) hit[k][r] = stepped[k].valid & same[r];
      end
    end

    assign row_d[c]  = row_keep ? stepped[0] : stepped[1];
    assign hit_d[c]  = row_keep ? hit[0] : hit[1];
    assign idle_d[c] = row_keep ? idle[0] : idle[1];
  end

  always_ff @(posedge clk) begin
    row_q  <= row_d;
    hit_q  <= hit_d;
    idle_q <= idle_d;
  end

  // WAY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sets; s++) begin
        valid_q[s]  <= '0;
        filled_q[s] <= '0;
        use_q[s]    <= '0;
        for (int w = 0; w < Ways; w++) rank_q[s][w] <= WayWidth'(w);
      end
    end else begin
      for (int s = 0; s < Sets; s++) begin
        for (int c = 0; c < 2; c++) begin
          if (wb_valid && (wb_q.set[c] == SetWidth'(s))) begin
            valid_q[s]  <= valid_q[s] | wb_q.alloc[c];
            filled_q[s] <= filled_q[s] & ~wb_q.alloc[c];
            rank_q[s]   <= wb_q.rank[c];
          end
        end
        if (fill_done && (fill_set == SetWidth'(s))) filled_q[s][fill_way] <= 1'b1;
        if (clear) begin
          valid_q[s]  <= '0;
          filled_q[s] <= '0;
        end
        for (int w = 0; w < Ways; w++) begin
          if (use_up[s][w] && !use_down[s][w]) use_q[s][w] <= use_q[s][w] + 1'b1;
          else if (use_down[s][w] && !use_up[s][w]) use_q[s][w] <= use_q[s][w] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid) begin
      for (int c = 0; c < 2; c++) begin
        for (int r = 0; r < 2; r++) begin
          if (wb_q.miss[c][r]) tag_q[wb_q.set[c]][wb_q.way[c][r]] <= wb_q.tag[c][r];
        end
      end
    end
  end

  // FILL STATE QUERY
  // The fill state of the head descriptor is registered as well. A new head
  // from the look-up takes its hits from the row registers, and its misses
  // start unfilled. The commits of this cycle never touch the ways of queued
  // blocks, because those are in use, but the queued block's own commit can
  // still wait in the write-back registers.
  logic [1:0][1:0] filled_q_head;
  logic [1:0][1:0] queued_alloc;
  logic [1:0][1:0] filled_hold;
  logic [1:0][1:0] filled_queued;
  logic [1:0][1:0] filled_fresh;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < 2; r++) begin
        filled_hold[c][r] = filled_q_head[c][r] || (fill_done && (fill_set == query_set[c])
            && (fill_way == query_way[c][r]));
        queued_alloc[c][r] = 1'b0;
        for (int j = 0; j < 2; j++) begin
          if (wb_valid && (wb_q.set[j] == queue_set[c]) && wb_q.alloc[j][queue_way[c][r]]) begin
            queued_alloc[c][r] = 1'b1;
          end
        end
        filled_queued[c][r] = (filled_q[queue_set[c]][queue_way[c][r]] && !queued_alloc[c][r])
            || (fill_done
            && (fill_set == queue_set[c]) && (fill_way == queue_way[c][r]));
        filled_fresh[c][r] = !look_miss[c][r] && (row_q[c].filled[look_way[c][r]] || (fill_done
            && (fill_set == look_set[c]) && (fill_way == look_way[c][r])));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (query_load) filled_q_head <= query_queued ? filled_queued : filled_fresh;
    else filled_q_head <= filled_hold;
  end

  assign query_filled = filled_q_head;

  // CHECKS
  logic [1:0][1:0][UseWidth-1:0] release_use;
  logic                          any_in_use;
  logic [1:0]                    row_current;
  logic [1:0][1:0]               query_current;
  row_t [1:0]                    row_now;
  row_t [1:0]                    query_now;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < 2; r++) begin
        release_use[c][r] = use_q[release_set[c]][release_way[c][r]];
      end
    end
    any_in_use = 1'b0;
    for (int s = 0; s < Sets; s++) any_in_use = any_in_use || (use_q[s] != '0);
    for (int c = 0; c < 2; c++) begin
      row_now[c] = fold(
        '{
            valid: valid_q[look_set[c]],
            filled: filled_q[look_set[c]],
            uses: use_q[look_set[c]],
            rank: rank_q[look_set[c]],
            tag: tag_q[look_set[c]]
        },
        look_set[c],
        wb_valid,
        wb_q
      );
      query_now[c] = fold(
        '{
            valid: valid_q[query_set[c]],
            filled: filled_q[query_set[c]],
            uses: use_q[query_set[c]],
            rank: rank_q[query_set[c]],
            tag: tag_q[query_set[c]]
        },
        query_set[c],
        wb_valid,
        wb_q
      );
      for (int r = 0; r < 2; r++) begin
        query_current[c][r] = !release_used[c][r]
            || (filled_q_head[c][r] == query_now[c].filled[query_way[c][r]]);
      end
      row_current[c] = (row_q[c].valid == row_now[c].valid)
          && (row_q[c].filled == row_now[c].filled) && (row_q[c].uses == row_now[c].uses)
          && (row_q[c].rank == row_now[c].rank);
      for (int w = 0; w < Ways; w++) begin
        if (row_now[c].valid[w] && (row_q[c].tag[w] != row_now[c].tag[w])) row_current[c] = 1'b0;
        if (idle_q[c][w] != (row_now[c].uses[w] == '0)) row_current[c] = 1'b0;
        for (int r = 0; r < 2; r++) begin
          if (hit_q[c][r][w] != (row_now[c].valid[w] && (row_now[c].tag[w] == look_tag[c][r]))) begin
            row_current[c] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_check_column
    for (genvar r = 0; r < 2; r++) begin : g_check_row
      use_overflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          look_commit && g_column[c].used[r] |-> chosen_use[c][r] != UseMax);
      use_underflow_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          release_valid && release_used[c][r] |-> release_use[c][r] != '0);
      retag_idle_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          look_commit && look_miss[c][r] |-> chosen_use[c][r] == '0);
      retag_no_fill_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          look_commit && look_miss[c][r] && chosen_valid[c][r] |-> chosen_filled[c][r]);
      hit_unique_a :
      assert property (@(posedge clk) disable iff (!rst_n) look_valid |-> $onehot0(
          g_column[c].hit_mask[r]
      ));
    end
    rows_distinct_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        look_commit && g_column[c].used[1] |-> look_way[c][0] != look_way[c][1]);
  end

  row_current_a :
  assert property (@(posedge clk) disable iff (!rst_n) look_valid |-> &row_current);
  query_current_a :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> &query_current);
  sets_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_valid && look_two_cols |-> look_set[0] != look_set[1]);
  clear_unused_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !any_in_use && !look_valid && !wb_valid);
  fill_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done |-> valid_q[fill_set][fill_way] && !filled_q[fill_set][fill_way]);

endmodule
