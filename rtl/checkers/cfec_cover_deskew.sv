// Cover points of the deskew resynchronization rules, skew limit and lane map.
module cfec_cover_deskew
  import cfec_pkg::*;
#(
    parameter int LEAD_W = 11
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tick,
    input logic                          decide,
    input logic                          rule_late,
    input logic                          rule_lag,
    input logic                          rule_lost,
    input logic                          resync_pending,
    input logic                          within_limit,
    input logic signed [LEAD_W-1:0]      latest,
    input logic signed [LEAD_W-1:0]      earliest,
    input logic        [       7:0]      limit,
    input logic        [ CORES-1:0]      enabled,
    input logic        [ CORES-1:0]      usable,
    input logic                          skew_overflow,
    input logic        [ CORES-1:0]      logical_mapped,
    input logic        [ CORES-1:0][1:0] logical_source,
    input logic        [ CORES-1:0]      id_alarm,
    input logic                          out_frame_start,
    input logic        [ CORES-1:0]      out_substituted,
    input logic                          data_start,
    input logic        [ CORES-1:0]      data_served,
    input logic        [ CORES-1:0]      lane_missed,
    input logic                          out_three_core,
    input logic                          frame_boundary,
    input logic                          synced,
    input logic        [ CORES-1:0]      sample_enable,
    input logic        [ CORES-1:0]      boundary_enable,
    input logic                          out_resync,
    input logic                          out_valid,
    input logic                          search_restart,
    input logic                          any_start,
    input logic                          resync_act,
    input logic                          frame_tick,
    input logic        [ CORES-1:0]      locked,
    input logic        [ CORES-1:0]      previous_valid,
    input logic                          lead_valid,
    input logic        [ CORES-1:0]      known,
    input logic        [ CORES-1:0]      far
);

  logic rules;
  logic at_limit;
  logic slipping;
  logic [CORES-1:0] remapped;
  logic [CORES-1:0] live_lanes;

  assign rules = rule_late || rule_lag || rule_lost;
  assign at_limit = within_limit && (LEAD_W + 1)'(earliest) - (LEAD_W + 1)'(latest)
      == (LEAD_W + 1)'(limit);
  assign slipping = |(enabled & ~usable) && |usable;
  assign live_lanes = out_three_core ? 4'b0111 : 4'b1111;

  always_comb begin
    for (int lane = 0; lane < CORES; lane++) begin
      remapped[lane] = logical_mapped[lane] && logical_source[lane] != 2'(lane);
    end
  end

  // Search holding a start of its boundary clock
  logic boundary_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_taken <= 1'b0;
    end else if (search_restart) begin
      boundary_taken <= any_start;
    end
  end

  // Lanes with two starts in their lock at the read time
  logic [CORES-1:0] two_starts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_starts <= '0;
    end else if (frame_tick) begin
      two_starts <= locked & previous_valid;
    end
  end

  // RESYNCHRONIZATION RULES
  c_resync_late_lane :
  cover property (@(posedge clk) rst_n && tick && decide && rule_late);

  c_resync_lag :
  cover property (@(posedge clk) rst_n && tick && decide && rule_lag);

  c_resync_lost :
  cover property (@(posedge clk) rst_n && tick && decide && rule_lost);

  c_resync_request :
  cover property (@(posedge clk) rst_n && tick && decide && resync_pending && !rules);

  c_resync_request_with_rule :
  cover property (@(posedge clk) rst_n && tick && decide && resync_pending && rules);

  // SKEW LIMIT
  c_skew_at_limit :
  cover property (@(posedge clk) rst_n && tick && decide && at_limit);

  c_slip_at_skew_limit :
  cover property (@(posedge clk) rst_n && tick && decide && at_limit && slipping);

  c_skew_overflow :
  cover property (@(posedge clk) rst_n && skew_overflow);

  // LANE MAP
  c_lane_remapped :
  cover property (@(posedge clk) rst_n && |remapped);

  c_id_alarm :
  cover property (@(posedge clk) rst_n && |id_alarm);

  c_lane_substituted :
  cover property (@(posedge clk)
    rst_n && out_frame_start && |(out_substituted & live_lanes)
        && (out_substituted & live_lanes) != live_lanes);

  // MISSED ALIGNMENT WORDS
  logic [CORES-1:0] served_missed;

  assign served_missed = data_served & lane_missed;

  c_missed_frame :
  cover property (@(posedge clk) rst_n && data_start && served_missed != '0
      && served_missed == data_served);

  c_missed_lane_kept :
  cover property (@(posedge clk) rst_n && data_start && served_missed != '0
      && served_missed != data_served);

  // ID BOUND AND RESYNCHRONIZATION REPORT
  c_bound_moves_unsynchronized :
  cover property (@(posedge clk)
    rst_n && frame_boundary && !synced && sample_enable != boundary_enable);

  c_report_with_last_clock :
  cover property (@(posedge clk) rst_n && out_resync && out_valid);

  c_report_after_frame :
  cover property (@(posedge clk) rst_n && out_resync && !out_valid);

  // RESYNCHRONIZATION SEARCH AND LATE-LANE PARTICIPATION
  c_search_boundary_start :
  cover property (@(posedge clk) rst_n && resync_act && boundary_taken);

  c_lane_missed_last_start :
  cover property (@(posedge clk) rst_n && tick && lead_valid && |(two_starts & ~known & ~far));

endmodule

bind cfec_deskew cfec_cover_deskew u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .tick           (u_read.tick),
    .decide         (u_read.s2_valid),
    .rule_late      (u_read.rule_late),
    .rule_lag       (u_read.rule_lag),
    .rule_lost      (u_read.rule_lost),
    .resync_pending (u_read.resync_pending),
    .within_limit   (u_read.within_limit),
    .latest         (u_read.s2_latest),
    .earliest       (u_read.s2_earliest),
    .limit          (u_read.config_limit),
    .enabled        (u_read.s2_enable),
    .usable         (u_read.s2_usable),
    .skew_overflow  (skew_overflow),
    .logical_mapped (logical_mapped),
    .logical_source (logical_source),
    .id_alarm       (id_alarm),
    .out_frame_start(out.valid && out.frame_start),
    .out_substituted(out.substituted),
    .data_start     (data_valid && data_frame_start),
    .data_served    (data_served),
    .lane_missed    (lane_missed),
    .out_three_core (out.three_core),
    .frame_boundary (frame_boundary),
    .synced         (deskew_synced),
    .sample_enable  (sample_enable),
    .boundary_enable(u_read.boundary_enable),
    .out_resync     (out.resync),
    .out_valid      (out.valid),
    .search_restart (u_read.search_restart),
    .any_start      (u_read.any_start),
    .resync_act     (u_read.tick && u_read.leaving),
    .frame_tick     (u_read.frame_tick),
    .locked         (locked),
    .previous_valid (previous_valid),
    .lead_valid     (u_read.s1_valid),
    .known          (u_read.s1_known),
    .far            (u_read.s1_far)
);
