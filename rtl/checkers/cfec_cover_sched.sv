// Cover points of bank gating, early end and the block flags.
module cfec_cover_sched
  import cfec_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             issuing,
    input logic [      3:0] slot_index,
    input logic             iteration_start,
    input logic [BANKS-1:0] gated_now,
    input logic [BANKS-1:0] gated,
    input logic [BANKS-1:0] bank_read,
    input logic [BANKS-1:0] pair_ready,
    input logic             early_now,
    input logic             early_end,
    input logic             retire_slot,
    input logic             retire_failed,
    input logic             leaving_held,
    input logic             leaving_erased,
    input logic             leaving_before_missed,
    input logic             leaving_w0_flip,
    input logic             first_write,
    input logic             discontinuity,
    input logic             forced_shift,
    input logic             flushing
);

  // POWER
  c_bank_gated :
  cover property (@(posedge clk) rst_n && issuing && iteration_start && |(gated_now & pair_ready));

  // A bank gated through the second iteration reads again at slot 0
  c_gated_bank_reopens :
  cover property (@(posedge clk) rst_n && issuing && slot_index == '0 && |(gated & bank_read));

  c_early_end :
  cover property (@(posedge clk)
    rst_n && issuing && early_now && !early_end && slot_index != 4'(ISSUE_SLOTS - 1));

  // BLOCK FLAGS
  c_retire_nonzero :
  cover property (@(posedge clk) rst_n && retire_slot && retire_failed);

  c_w0_flip_flag :
  cover property (@(posedge clk) rst_n && retire_slot && leaving_held && leaving_w0_flip);

  c_erased_block_flag :
  cover property (@(posedge clk) rst_n && retire_slot && leaving_held && leaving_erased);

  // Flagged for the missed frame above it, with a zero store and no erasure
  c_before_missed_flag :
  cover property (@(posedge clk)
    rst_n && retire_slot && leaving_held && leaving_before_missed && !leaving_erased
        && !retire_failed);

  c_discontinuity_block :
  cover property (@(posedge clk) rst_n && first_write && discontinuity);

  // FLUSH
  c_forced_shift :
  cover property (@(posedge clk) rst_n && forced_shift);

  c_forced_shift_back_to_back :
  cover property (@(posedge clk) rst_n && forced_shift && issuing);

  c_flush_ends_at_write :
  cover property (@(posedge clk) rst_n && flushing && first_write);

endmodule

bind cfec_sched cfec_cover_sched u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .issuing        (issuing),
    .slot_index     (slot_index),
    .iteration_start(iteration_start),
    .gated_now      (gated_now),
    .gated          (gated),
    .bank_read      (issue.bank_read),
    .pair_ready     (pair_ready),
    .early_now      (early_now),
    .early_end      (early_end),
    .retire_slot    (retire_slot),
    .retire_failed  (retire_failed),
    .leaving_held   (blocks[leaving_slot].held),
    .leaving_erased (blocks[leaving_slot].erased),
    .leaving_before_missed(blocks[leaving_slot].before_missed),
    .leaving_w0_flip(leaving_w0_flip),
    .first_write    (fill_first),
    .discontinuity  (fill.discontinuity),
    .forced_shift   (forced_shift),
    .flushing       (flushing)
);
