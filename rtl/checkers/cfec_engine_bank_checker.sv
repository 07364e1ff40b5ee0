// Assertions bound into every engine bank.
module cfec_engine_bank_checker
  import cfec_pkg::*;
#(
    parameter int STAGES = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clock_enable,
    input logic                           gate_enable,
    input logic                           advance,
    input logic                           bank_read,
    input logic                           pipeline_busy,
    input logic                           read_valid,
    input logic [STAGES-1:0]              tag_valid,
    input logic                           tag_valid_last,
    input logic                           output_valid,
    input logic [ENGINE_LANES-1:0]        lane_active_last,
    input logic [ENGINE_LANES-1:0]        engine_valid,
    input logic [ENGINE_LANES-1:0]        engine_decoded,
    input logic [ENGINE_LANES-1:0]        engine_accept,
    input logic [ENGINE_LANES-1:0][  1:0] engine_flip_valid,
    input pos_t [ENGINE_LANES-1:0][  1:0] engine_position,
    input logic [ENGINE_LANES-1:0][N-1:0] row_marks,
    input logic [ENGINE_LANES-1:0][N-1:0] col_marks,
    input logic [ENGINE_LANES-1:0]        candidate_valid,
    input logic [ENGINE_LANES-1:0]        candidate_decoded,
    input logic [ENGINE_LANES-1:0][  1:0] candidate_flip_valid,
    input pos_t [ENGINE_LANES-1:0][  1:0] candidate_position
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // GATING
  // A read in a slot with the scheduler enable low would be lost if the
  // pipeline were idle, so the enable must be high in every read slot.
  a_read_gate_open :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    advance && bank_read |-> clock_enable)
  else $error("%m: read while its clock enable is low");

  a_busy_gate_open :
  assert property (@(posedge clk) disable iff (!started || !rst_n) pipeline_busy |-> gate_enable)
  else $error("%m: clock gated with a decode in flight");

  // The gated registers must take every read and move every decode on, so a
  // closed clock in a clock that needs it shows up as a stuck stage
  a_read_taken :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    advance |=> read_valid == $past(bank_read))
  else $error("%m: lost a read to its clock gate");

  a_decodes_move_on :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    advance |=> tag_valid == $past({tag_valid[STAGES-2:0], read_valid})
                && output_valid == $past(tag_valid[STAGES-1]))
  else $error("%m: lost a decode in flight to its clock gate");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!started || !rst_n) !$isunknown(
      {clock_enable, advance, bank_read, candidate_valid, candidate_decoded, candidate_flip_valid}
  ))
  else $error("%m: control signal unknown");

  // LANES AND TAGS
  a_lanes_follow_tags :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    engine_valid == {ENGINE_LANES{tag_valid_last}})
  else $error("%m: engine valids differ from the tag pipeline");

  a_lanes_follow_activity :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    engine_decoded == lane_active_last)
  else $error("%m: engine decodes differ from the lane activity");

  a_quiet_between_slots :
  assert property (@(posedge clk) disable iff (!started || !rst_n) !advance |=> $stable(
      candidate_valid
  ) && $stable(
      candidate_decoded
  ) && $stable(
      candidate_flip_valid
  ) && $stable(
      output_valid
  ))
  else $error("%m: candidates moved on a clock without advance");

  a_decoded_with_read :
  assert property (@(posedge clk) disable iff (!started || !rst_n)
    |candidate_decoded |-> output_valid)
  else $error("%m: lane decoded without a read");

  // CANDIDATES
  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
    logic [1:0] marked;

    always_comb begin
      for (int flip = 0; flip < 2; flip++) begin
        int position;
        position = int'(engine_position[lane][flip]);
        if (position >= N) marked[flip] = row_marks[lane][position-N];
        else marked[flip] = col_marks[lane][position];
      end
    end

    a_accept_is_decode :
    assert property (@(posedge clk) disable iff (!started || !rst_n)
      engine_accept[lane] |-> engine_decoded[lane] && engine_flip_valid[lane] != 2'b00)
    else $error("%m: lane %0d accepted without a flip", lane);

    a_flips_packed :
    assert property (@(posedge clk) disable iff (!started || !rst_n)
      candidate_flip_valid[lane] inside {2'b00, 2'b01, 2'b11})
    else $error("%m: lane %0d flip valids not packed from flip 0", lane);

    a_flips_ordered :
    assert property (@(posedge clk) disable iff (!started || !rst_n)
      candidate_flip_valid[lane] == 2'b11
      |-> candidate_position[lane][0] < candidate_position[lane][1])
    else $error("%m: lane %0d flips out of order", lane);

    a_flips_in_codeword :
    assert property (@(posedge clk) disable iff (!started || !rst_n)
      candidate_flip_valid[lane][0] |-> candidate_position[lane][0] < pos_t'(CW_LEN)
                                        && candidate_position[lane][1] < pos_t'(CW_LEN))
    else $error("%m: lane %0d flip beyond the codeword", lane);

    a_candidate_has_flips :
    assert property (@(posedge clk) disable iff (!started || !rst_n)
      candidate_valid[lane] == (candidate_flip_valid[lane] != 2'b00))
    else $error("%m: lane %0d candidate valid and flips disagree", lane);

    // A marked flip rejects the decode, an unmarked one keeps it
    a_reliability_rule :
    assert property (@(posedge clk) disable iff (!started || !rst_n)
      advance |=> candidate_valid[lane]
                  == $past(
        engine_accept[lane] && !(|(engine_flip_valid[lane] & marked))
    ))
    else $error("%m: lane %0d reliability rule broken", lane);
  end

endmodule

bind cfec_engine_bank cfec_engine_bank_checker #(
    .STAGES(ENGINE_LATENCY)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .clock_enable        (clock_enable),
    .gate_enable         (gate_enable),
    .advance             (issue.advance),
    .bank_read           (bank_read),
    .pipeline_busy       (pipeline_busy),
    .read_valid          (read_valid),
    .tag_valid           (tag_valid),
    .tag_valid_last      (tag_valid[ENGINE_LATENCY-1]),
    .output_valid        (output_valid),
    .lane_active_last    (lane_active[ENGINE_LATENCY-1]),
    .engine_valid        (engine_valid),
    .engine_decoded      (engine_decoded),
    .engine_accept       (engine_accept),
    .engine_flip_valid   (engine_flip_valid),
    .engine_position     (engine_position),
    .row_marks           (row_marks),
    .col_marks           (col_marks),
    .candidate_valid     (candidates.valid),
    .candidate_decoded   (candidates.decoded),
    .candidate_flip_valid(candidates.flip_valid),
    .candidate_position  (candidates.position)
);
