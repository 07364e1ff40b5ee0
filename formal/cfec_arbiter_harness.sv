// Proof harness that runs the commit arbiter and the syndrome store on free engine results.
module cfec_arbiter_harness
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             interval_start,  // the write that completes a block
    input logic [BANKS-1:0] bank_read,

    input logic  [BANKS-1:0][ENGINE_LANES-1:0]       candidate_valid,
    input synd_t [BANKS-1:0][ENGINE_LANES-1:0]       candidate_syndrome,
    input logic  [BANKS-1:0][ENGINE_LANES-1:0][1:0]  candidate_flip,
    input pos_t  [BANKS-1:0][ENGINE_LANES-1:0][1:0]  candidate_position,

    output logic [FLIP_PORTS-1:0] flip_valid,
    output logic [ $clog2(ENGINES+1)-1:0] engine_decodes,
    output logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes
);

  localparam int SLOT_COUNT_W = $clog2(ISSUE_SLOTS + 1);

  cfec_fill_if fill ();
  cfec_issue_if issue ();
  cfec_store_ctrl_if store_control ();
  cfec_commit_if commit ();
  cfec_flip_if flips ();
  cfec_candidate_if candidates[BANKS] ();

  synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes;

  // ISSUE SLOTS
  // An interval has 16 consecutive issue slots from the clock after the
  // completing write, and the next one can follow at once or after any gap.
  slot_t                    fill_block;
  logic  [SLOT_COUNT_W-1:0] slot_count;  // ISSUE_SLOTS between intervals
  logic                     shift;

  assign shift = interval_start && slot_count >= SLOT_COUNT_W'(ISSUE_SLOTS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_block <= '0;
      slot_count <= SLOT_COUNT_W'(ISSUE_SLOTS);
    end else if (shift) begin
      fill_block <= fill_block + slot_t'(1);
      slot_count <= '0;
    end else if (slot_count < SLOT_COUNT_W'(ISSUE_SLOTS)) begin
      slot_count <= slot_count + SLOT_COUNT_W'(1);
    end
  end

  always_comb begin
    issue.advance = slot_count < SLOT_COUNT_W'(ISSUE_SLOTS);
    issue.slot_index = slot_count[3:0];
    issue.tile = slot_count[2:0];
    issue.bank_read = bank_read & {BANKS{issue.advance}};
    for (int bank = 0; bank < BANKS; bank++) begin
      issue.bank_store[bank] = store_t'(fill_block + slot_t'(SLOTS - BANKS + bank));
      issue.bank_newer[bank] = fill_block + slot_t'(SLOTS - BANKS + bank);
      issue.bank_older[bank] = fill_block + slot_t'(SLOTS - BANKS - 1 + bank);
    end
  end

  // STORE ROLES
  // Fills and clears change syndromes only, never the touched flags, so they
  // are left out.
  assign fill.valid = 1'b0;
  assign fill.rows = '0;
  assign fill.write_index = '0;
  assign fill.block_start = 1'b0;
  assign fill.frame_start = 1'b0;
  assign fill.erased = 1'b0;
  assign fill.discontinuity = 1'b0;

  assign store_control.leading_store = store_t'(fill_block);
  assign store_control.accumulator_store = store_t'(fill_block + slot_t'(1));
  assign store_control.clear = 1'b0;
  assign store_control.clear_store = '0;

  // FREE ENGINE RESULTS
  // A t = 2 decode flips two distinct positions of its codeword
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign candidates[bank].valid = candidate_valid[bank];
    assign candidates[bank].decoded = candidate_valid[bank];
    assign candidates[bank].syndrome = candidate_syndrome[bank];
    assign candidates[bank].flip_valid = candidate_flip[bank];
    assign candidates[bank].position = candidate_position[bank];
    assign candidates[bank].tile = '0;
    assign candidates[bank].read_slot = '0;

    for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
      m_positions_in_codeword :
      assume property (@(posedge clk)
          int'(candidate_position[bank][lane][0]) < CW_LEN
          && int'(candidate_position[bank][lane][1]) < CW_LEN);

      m_positions_differ :
      assume property (@(posedge clk)
          !(candidate_flip[bank][lane][0] && candidate_flip[bank][lane][1])
          || candidate_position[bank][lane][0] != candidate_position[bank][lane][1]);
    end
  end

  // UNITS
  cfec_synd_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill.sink),
      .issue         (issue.follower),
      .control       (store_control.store),
      .commit        (commit.store),
      .read_syndromes(read_syndromes)
  );

  cfec_commit_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue.follower),
      .candidates    (candidates),
      .flips         (flips.arbiter),
      .commit        (commit.arbiter),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

  assign flip_valid = flips.valid;

endmodule
