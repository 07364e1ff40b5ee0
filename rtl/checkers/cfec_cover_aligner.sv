// Cover points of the lock, unlock and lane-marker rules of one aligner.
module cfec_cover_aligner
  import cfec_pkg::*;
#(
    parameter int RUN_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             settings_changed,
    input logic [      1:0] state,
    input logic             at_expected,
    input logic             expected_match,
    input logic [RUN_W-1:0] miss_run,
    input logic [      3:0] unlock_count,
    input logic             frame_start,
    input logic             frame_missed,
    input logic             marker_right,
    input logic             id_readable,
    input logic [RUN_W-1:0] id_run,
    input logic             locked,
    input logic             core_id_valid,
    input logic             qam,
    input logic             three_core
);

  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] LOCK = 2'd2;

  logic expected_clock;
  logic last_miss;

  assign expected_clock = rst_n && valid && !settings_changed && at_expected;
  assign last_miss = 5'(miss_run) + 5'd1 >= 5'(unlock_count);

  // HUNT, CHECK AND LOCK
  c_lock :
  cover property (@(posedge clk) rst_n && locked && !$past(locked));

  c_check_miss :
  cover property (@(posedge clk) expected_clock && state == CHECK && !expected_match);

  c_lock_miss_tolerated :
  cover property (@(posedge clk) expected_clock && state == LOCK && !expected_match && !last_miss);

  c_unlock_on_misses :
  cover property (@(posedge clk) expected_clock && state == LOCK && !expected_match && last_miss);

  c_settings_change_in_lock :
  cover property (@(posedge clk) rst_n && valid && settings_changed && state == LOCK);

  c_missed_frame_marked :
  cover property (@(posedge clk) rst_n && frame_start && frame_missed);

  // LANE MARKER
  c_bad_marker_in_lock :
  cover property (@(posedge clk) rst_n && frame_start && locked && !marker_right);

  c_id_from_wrong_marker :
  cover property (@(posedge clk) rst_n && frame_start && locked && id_readable && !marker_right);

  c_id_marker_skipped_in_run :
  cover property (@(posedge clk) rst_n && frame_start && locked && !id_readable && id_run != '0);

  c_core_id_accepted :
  cover property (@(posedge clk) rst_n && core_id_valid && !$past(core_id_valid));

  c_lock_qam :
  cover property (@(posedge clk) rst_n && locked && qam);

  c_lock_three_core :
  cover property (@(posedge clk) rst_n && locked && three_core);

endmodule

bind cfec_aligner cfec_cover_aligner #(
    .RUN_W(RUN_W)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid           (valid_3),
    .settings_changed(settings_changed),
    .state           (state),
    .at_expected     (at_expected),
    .expected_match  (expected_match),
    .miss_run        (miss_run),
    .unlock_count    (cfg.unlock_count),
    .frame_start     (frame_start_b),
    .frame_missed    (frame_missed),
    .marker_right    (marker_right),
    .id_readable     (id_readable),
    .id_run          (id_run),
    .locked          (lane.locked),
    .core_id_valid   (lane.core_id_valid),
    .qam             (qam_3),
    .three_core      (three_3)
);
