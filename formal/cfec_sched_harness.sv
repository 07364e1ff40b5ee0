// Proof harness that runs the window scheduler on free zero flags, flips and fills.
module cfec_sched_harness
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic fill_valid,
    input logic fill_frame_start,
    input logic fill_erased,
    input logic fill_discontinuity,
    input logic fill_frame_missed,
    input logic fill_flush,

    input logic              gate_enable,
    input logic              three_core,
    input logic [       1:0] rel_threshold,
    input logic [STORES-1:0] store_zero,
    input logic              w0_flip,
    input slot_t             w0_slot,
    input logic              drain_first_group,

    output logic              drain_start,
    output slot_t             drain_slot,
    output logic              block_valid,
    output logic              block_flagged,
    output logic [BANKS-1:0]  bank_read,
    output logic [BANKS-1:0]  bank_clock_enable,
    output logic              store_clear
);

  cfec_fill_if fill ();
  cfec_cfg_if cfg ();
  cfec_issue_if issue ();
  cfec_store_ctrl_if store_control ();
  cfec_commit_if commit_flags ();
  cfec_window_ctrl_if window_control ();
  cfec_block_if block ();

  // FILL SEQUENCE
  // Writes come in block order, as the interleaver sends them, at any rate.
  // The flush strobe comes between blocks, in a clock without a write.
  logic [3:0] write_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
    end else if (fill_valid) begin
      write_index <= write_index + 4'(1);
    end
  end

  assign fill.valid = fill_valid;
  assign fill.rows = '0;
  assign fill.write_index = write_index;
  assign fill.block_start = write_index == '0;
  assign fill.frame_start = fill_frame_start;
  assign fill.erased = fill_erased;
  assign fill.discontinuity = fill_discontinuity;
  assign fill.frame_missed = fill_frame_missed;
  assign fill.three_core = three_core;
  assign fill.rel_threshold = rel_threshold;
  assign fill.flush = fill_flush && !fill_valid && write_index == '0;

  // FREE CONTROL
  assign cfg.modulation = MOD_QPSK;
  assign cfg.core_enable = '1;
  assign cfg.gate_enable = gate_enable;
  assign cfg.aw_tolerance = '0;
  assign cfg.lock_count = '0;
  assign cfg.unlock_count = '0;
  assign cfg.id_persist = '0;
  assign cfg.read_margin = '0;
  assign cfg.lost_frames = '0;
  assign cfg.rel_threshold = rel_threshold;
  assign cfg.ewma_shift = '0;
  assign cfg.ber_edge = '0;
  assign cfg.fault_level = '0;
  assign cfg.fault_enter = '0;
  assign cfg.fault_exit = '0;
  assign cfg.three_core = 1'b0;
  assign cfg.resync_request = 1'b0;
  assign cfg.apply_pending = 1'b0;
  assign cfg.apply_load = 1'b0;

  assign store_control.zero = store_zero;
  assign commit_flags.w0_flip = w0_flip;
  assign commit_flags.w0_slot = w0_slot;

  cfec_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .fill             (fill.sink),
      .cfg              (cfg.unit),
      .issue            (issue.scheduler),
      .store_control    (store_control.scheduler),
      .commit_flags     (commit_flags.scheduler),
      .window_control   (window_control.scheduler),
      .drain_first_group(drain_first_group),
      .block            (block.source),
      .bank_clock_enable(bank_clock_enable)
  );

  assign drain_start = window_control.drain_start;
  assign drain_slot = window_control.drain_slot;
  assign block_valid = block.valid;
  assign block_flagged = block.flagged;
  assign bank_read = issue.bank_read;
  assign store_clear = store_control.clear;

endmodule
