// Syndrome store invariant of the proof build, bound into its harness.
module cfec_proof_checker
  import cfec_pkg::*;
#(
    localparam int SLOT_COUNT_W = $clog2(ISSUE_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                              fill_valid,
    input slot_t                             fill_slot,
    input logic  [               3:0]        fill_write_index,
    input soft_t [ROWS_PER_WRITE-1:0][N-1:0] fill_rows,
    input logic                              clear,

    input logic                    shift,
    input logic [       SLOTS-1:0] held,
    input logic [SLOT_COUNT_W-1:0] slot_count,
    input logic                    retiring_cleared,

    input logic                                 fill_stage_valid,
    input slot_t                                fill_stage_slot,
    input logic  [$clog2(WRITES_PER_BLOCK)-1:0] fill_stage_group,

    input logic [FLIP_PORTS-1:0] flip_valid,
    input row_t [FLIP_PORTS-1:0] flip_row,
    input row_t [FLIP_PORTS-1:0] flip_column,

    input synd_t [STORES-1:0][N-1:0] stores,
    input logic  [     N-1:0]        window_flips[SLOTS][N]
);

  // CONTRIBUTIONS
  // Built here from the code definition rather than taken from the package, so
  // that a wrong table in the design shows up as a mismatch.
  typedef synd_t [2*N-1:0] contribution_table_t;

  function automatic gf_t times_alpha(input gf_t value);
    logic [M:0] product;
    logic [M:0] polynomial;
    case (M)
      4: polynomial = (M + 1)'('h13);
      6: polynomial = (M + 1)'('h43);
      default: polynomial = (M + 1)'('h11D);
    endcase
    product = {value, 1'b0};
    if (product[M]) product ^= polynomial;
    return product[M-1:0];
  endfunction

  function automatic gf_t alpha_power(input int exponent);
    gf_t value;
    value = gf_t'(1);
    for (int step = 0; step < exponent % ((1 << M) - 1); step++) begin
      value = times_alpha(value);
    end
    return value;
  endfunction

  function automatic contribution_table_t contribution_table();
    contribution_table_t table_out;
    for (int position = 0; position < 2 * N - 1; position++) begin
      int exponent;
      exponent = 2 * N - 2 - position;
      table_out[position] = {1'b1, alpha_power(3 * exponent), alpha_power(exponent)};
    end
    table_out[2*N-1] = {1'b1, {(2 * M) {1'b0}}};
    return table_out;
  endfunction

  localparam contribution_table_t CONTRIBUTIONS = contribution_table();

  // Values sampled before the first reset are not checked. The flag starts
  // from its declared value, since nothing resets it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // HARD DECISIONS AS FILLED
  logic [SLOTS-1:0][N-1:0][N-1:0] hard;

  always @(posedge clk) begin
    if (fill_valid) begin
      for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
        for (int column = 0; column < N; column++) begin
          hard[fill_slot][int'(fill_write_index)*ROWS_PER_WRITE+offset][column] <=
              fill_rows[offset][column][SOFT_W-1];
        end
      end
    end
  end

  // The window takes a row write one clock after the store does, and clears
  // that row's flip states then. Until it has, the old flips of the row are
  // left out.
  logic [SLOTS-1:0][N-1:0][N-1:0] bits;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int row = 0; row < N; row++) begin
        logic cleared_row;
        cleared_row = fill_stage_valid && fill_stage_slot == slot_t'(slot)
            && row / ROWS_PER_WRITE == int'(fill_stage_group);
        bits[slot][row] = hard[slot][row] ^ (cleared_row ? '0 : window_flips[slot][row]);
      end
    end
  end

  // DISCARDED CROSSING UPDATES
  // A bank 0 column-part flip read in this interval changes a W0 bit that the
  // retiring store covers, but its update never reaches that store. Late
  // commits, applied up to slot RETIRE_SLOT - 2, aim at the column
  // accumulator instead, whose newer half is not covered.
  synd_t [N-1:0] discarded;
  synd_t [N-1:0] discarded_next;

  always_comb begin
    discarded_next = discarded;
    for (int index = 0; index < COMMIT_BUDGET; index++) begin
      int port;
      port = flip_port(0, FLIP_COLUMN_PART, index);
      if (flip_valid[port] && slot_count >= SLOT_COUNT_W'(RETIRE_SLOT - 1)) begin
        discarded_next[flip_row[port]] ^= CONTRIBUTIONS[N+int'(flip_column[port])];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear || shift) begin
      discarded <= '0;
    end else begin
      discarded <= discarded_next;
    end
  end

  // COVERAGE BY ROLE
  // While block n fills slot n, store s covers column s-1 of slot s-1 and row
  // s of slot s wherever those hold filled blocks, with these exceptions:
  // the leading store (n) and the column accumulator (n+1) see only the rows
  // of block n written so far, the accumulator has no newer half yet, and
  // the retiring store (n+2) covers nothing once it is cleared. A slot that a
  // forced shift passed over holds no block.
  logic [STORES-1:0][N-1:0] older_rows;
  logic [STORES-1:0][N-1:0] newer_rows;
  logic [N-1:0] written_rows;

  always_comb begin
    for (int row = 0; row < N; row++) begin
      written_rows[row] = row / ROWS_PER_WRITE < int'(fill_write_index);
    end

    for (int store = 0; store < STORES; store++) begin
      slot_t older;
      slot_t newer;
      slot_t role;
      newer = slot_t'(store);
      older = newer - slot_t'(1);
      role = newer - fill_slot;

      older_rows[store] = older == fill_slot ? written_rows : {N{held[older]}};
      newer_rows[store] = newer == fill_slot ? written_rows : {N{held[newer]}};
      if (role == slot_t'(1)) newer_rows[store] = '0;
      if (role == slot_t'(2) && retiring_cleared) begin
        older_rows[store] = '0;
        newer_rows[store] = '0;
      end
    end
  end

  // EXPECTED SYNDROMES
  synd_t [STORES-1:0][N-1:0] expected;

  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      slot_t older;
      older = slot_t'(store) - slot_t'(1);
      for (int entry = 0; entry < N; entry++) begin
        expected[store][entry] = '0;
        for (int row = 0; row < N; row++) begin
          if (older_rows[store][row] && bits[older][row][entry]) begin
            expected[store][entry] ^= CONTRIBUTIONS[row];
          end
        end
        for (int column = 0; column < N; column++) begin
          if (newer_rows[store][entry] && bits[store][entry][column]) begin
            expected[store][entry] ^= CONTRIBUTIONS[N+column];
          end
        end
        if (slot_t'(store) - fill_slot == slot_t'(2) && !retiring_cleared) begin
          expected[store][entry] ^= discarded[entry];
        end
      end
    end
  end

  // PROPERTIES
  // A proof run can take one store at a time. No store reads another, so the
  // invariant of each store is inductive on its own.
`ifdef CFEC_PROOF_STORE
  localparam int FIRST_STORE = `CFEC_PROOF_STORE;
  localparam int LAST_STORE = `CFEC_PROOF_STORE;
`else
  localparam int FIRST_STORE = 0;
  localparam int LAST_STORE = STORES - 1;
`endif

  for (genvar store = FIRST_STORE; store <= LAST_STORE; store++) begin : g_store
    for (genvar entry = 0; entry < N; entry++) begin : g_entry
      a_store_matches_window :
      assert property (@(posedge clk) !reset_seen || stores[store][entry] == expected[store][entry])
      else
        $error(
            "store %0d entry %0d holds %h, the window gives %h",
            store,
            entry,
            stores[store][entry],
            expected[store][entry]
        );
    end
  end

  // HARNESS AND WINDOW AGREEMENT
  // These hold by construction. They are asserted so that the induction
  // does not start from states the harness cannot reach.

  // The retiring store is cleared only at its retirement slot, after its
  // last late commit
  a_clear_after_late_commits :
  assert property (@(posedge clk)
      !reset_seen || !retiring_cleared || slot_count >= SLOT_COUNT_W'(RETIRE_SLOT))
  else $error("retiring store cleared in slot %0d", slot_count);

  // The row in the window's write stage is the last row the harness wrote
  logic stage_follows_fill;

  always_comb begin
    int writes;
    writes = int'(fill_write_index);
    stage_follows_fill = !fill_stage_valid
        || (writes != 0 && fill_stage_slot == fill_slot && int'(fill_stage_group) == writes - 1)
        || (writes == 0 && fill_stage_slot == fill_slot - slot_t'(1)
            && int'(fill_stage_group) == WRITES_PER_BLOCK - 1 && slot_count == '0);
  end

  a_stage_follows_fill :
  assert property (@(posedge clk) !reset_seen || stage_follows_fill)
  else $error("window write stage holds slot %0d group %0d", fill_stage_slot, fill_stage_group);

endmodule

bind cfec_proof_top cfec_proof_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fill_valid(fill.valid),
    .fill_slot(window_control.fill_slot),
    .fill_write_index(fill.write_index),
    .fill_rows(fill.rows),
    .fill_stage_valid(u_window.fill_write),
    .fill_stage_slot(u_window.fill_slot),
    .fill_stage_group(u_window.fill_group),
    .clear(store_control.clear),
    .shift(shift_next),
    .held(held),
    .slot_count(slot_count),
    .retiring_cleared(retiring_cleared),
    .flip_valid(flips.valid),
    .flip_row(flips.row),
    .flip_column(flips.column),
    .stores(u_store.stores),
    .window_flips(
    '{
        u_window.g_slot[0].u_slot.flips,
        u_window.g_slot[1].u_slot.flips,
        u_window.g_slot[2].u_slot.flips,
        u_window.g_slot[3].u_slot.flips,
        u_window.g_slot[4].u_slot.flips,
        u_window.g_slot[5].u_slot.flips,
        u_window.g_slot[6].u_slot.flips,
        u_window.g_slot[7].u_slot.flips
    }
    )
);
