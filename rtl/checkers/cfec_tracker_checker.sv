// Assertions bound into the channel-quality tracker.
module cfec_tracker_checker
  import cfec_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   set_load,
    input logic [      1:0]       next_tag,
    input logic [      1:0]       latest_tag,
    input logic                   close_5,
    input logic [TRIBS-1:0][15:0] scaled_5,
    input logic [TRIBS-1:0][23:0] ewma_latest,
    input logic [TRIBS-1:0][23:0] ewma_next,
    input logic [CORES-1:0]       core_fault,
    input logic [CORES-1:0]       fault_entered,
    input logic                   ber_sample_event,
    input logic [TRIBS-1:0][ 7:0] ber_margin_count,
    input logic [      7:0]       ber_sample_count
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // GROUP LAG
  // A strobe loads the set formed from the state two clocks earlier. The set
  // of group g needs the state after group g-2 then, and the state after
  // group g-1 may have landed as well.
  localparam int SET_STAGES = 2;

  logic [SET_STAGES-1:0] state_ready = '0;

  always @(posedge clk) begin
    state_ready <= {
      state_ready[SET_STAGES-2:0], latest_tag == next_tag - 2'd1 || latest_tag == next_tag - 2'd2
    };
  end

  a_state_lag :
  assert property (@(posedge clk) disable iff (!rst_n) started && set_load |-> state_ready[SET_STAGES-1])
  else
    $error(
        "group %0d took a set formed before the state after group %0d landed",
        next_tag,
        next_tag - 2'd2
    );

  // EWMA RANGE
  // An update moves E toward the new value and never past it, so nothing wraps
  for (genvar trib = 0; trib < TRIBS; trib++) begin : g_trib
    a_ewma_between :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && close_5 |->
        (ewma_next[trib] >= ewma_latest[trib] && ewma_next[trib] <= {scaled_5[trib], 8'h00})
        || (ewma_next[trib] <= ewma_latest[trib] && ewma_next[trib] >= {scaled_5[trib], 8'h00}))
    else $error("tributary %0d EWMA update left its range", trib);
  end

  // STATUS
  a_outputs_known :
  assert property (@(posedge clk) started && rst_n |-> !$isunknown(
      {core_fault, fault_entered, ber_sample_event}
  ))
  else $error("tracker status is unknown");

  a_fault_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && |fault_entered |-> (fault_entered & ~core_fault) == '0)
  else $error("fault entry pulse without a faulted core");

  a_group_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && ber_sample_event |->
      ber_sample_count != 0 && ber_sample_count <= 8'd64 && ber_sample_count[1:0] == 2'b00)
  else $error("a group closed with %0d subset values", ber_sample_count);

  for (genvar trib = 0; trib < TRIBS; trib++) begin : g_margin
    a_margin_in_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        started && ber_sample_event |-> ber_margin_count[trib] <= ber_sample_count)
    else $error("tributary %0d counts more margin values than the group holds", trib);
  end

endmodule

bind cfec_tracker cfec_tracker_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .set_load        (set_load),
    .next_tag        (next_tag),
    .latest_tag      (latest_tag),
    .close_5         (close_5),
    .scaled_5        (scaled_5),
    .ewma_latest     (ewma_latest),
    .ewma_next       (ewma_next),
    .core_fault      (core_fault),
    .fault_entered   (fault_entered),
    .ber_sample_event(ber_sample_event),
    .ber_margin_count(ber_margin_count),
    .ber_sample_count(ber_sample_count)
);
