// Cover points of the three arbitration drops.
module cfec_cover_commit_arbiter
  import cfec_pkg::*;
#(
    parameter  int DECODE_W = 1 + SYND_W + 2 * (2 + ROW_W),
    localparam int DECODES  = BANKS * ENGINE_LANES
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        advance,
    input logic                        after_shift,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DECODES*DECODE_W-1:0] selecting,    // only the valid bit of each decode is used
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [         DECODES-1:0] early_stale,
    input logic [         DECODES-1:0] late_stale,
    input logic [         DECODES-1:0] eligible,
    input logic [         DECODES-1:0] admitted,
    input logic [         DECODES-1:0] granted
);

  logic [DECODES-1:0] valid;

  always_comb begin
    for (int decode = 0; decode < DECODES; decode++) begin
      valid[decode] = selecting[decode*DECODE_W+DECODE_W-1];
    end
  end

  c_stale_drop_touched :
  cover property (@(posedge clk) rst_n && advance && |(valid & early_stale));

  c_stale_drop_last_commit :
  cover property (@(posedge clk) rst_n && advance && |(valid & late_stale & ~early_stale));

  c_stale_drop_across_shift :
  cover property (@(posedge clk) rst_n && advance && after_shift && |(valid & late_stale));

  c_budget_drop :
  cover property (@(posedge clk) rst_n && advance && |(eligible & ~admitted));

  c_same_slot_drop :
  cover property (@(posedge clk) rst_n && advance && |(admitted & ~granted));

endmodule

bind cfec_commit_arbiter cfec_cover_commit_arbiter #(
    .DECODE_W($bits(decode_t))
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .advance    (issue.advance),
    .after_shift(select_context.slot_index == '0),
    .selecting  (selecting),
    .early_stale(select_early_stale),
    .late_stale (late_stale),
    .eligible   (eligible),
    .admitted   (admitted),
    .granted    (granted)
);
