// Cover points of the decode rejections and the clock gate of one bank.
module cfec_cover_engine_bank
  import cfec_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    advance,
    input logic [ENGINE_LANES-1:0] engine_valid,
    input logic [ENGINE_LANES-1:0] engine_decoded,
    input logic [ENGINE_LANES-1:0] engine_accept,
    input logic [ENGINE_LANES-1:0] rejected,
    input logic                    gate_enable
);

  c_reliable_reject :
  cover property (@(posedge clk) rst_n && advance && |(engine_valid & engine_accept & rejected));

  c_decision_reject :
  cover property (@(posedge clk)
    rst_n && advance && |(engine_valid & engine_decoded & ~engine_accept));

  c_bank_clock_stopped :
  cover property (@(posedge clk) rst_n && !gate_enable);

endmodule

bind cfec_engine_bank cfec_cover_engine_bank u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .advance       (issue.advance),
    .engine_valid  (engine_valid),
    .engine_decoded(engine_decoded),
    .engine_accept (engine_accept),
    .rejected      (rejected),
    .gate_enable   (gate_enable)
);
