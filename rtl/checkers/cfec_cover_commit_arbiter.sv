// Cover points of the arbitration drops.
module cfec_cover_commit_arbiter
  import cfec_pkg::*;
#(
    localparam int DECODES = BANKS * ENGINE_LANES
) (
    input logic               clk,
    input logic               rst_n,
    input logic               advance,
    input logic               budget_far_shift,   // a shift two slots before the budget read
    input logic               select_near_shift,
    input logic [DECODES-1:0] valid,              // budget stage
    input logic [DECODES-1:0] early_stale,
    input logic [DECODES-1:0] eligible,
    input logic [DECODES-1:0] admitted,
    input logic [DECODES-1:0] far_stale,
    input logic [DECODES-1:0] select_admitted,
    input logic [DECODES-1:0] late_stale,
    input logic [DECODES-1:0] left,
    input logic [DECODES-1:0] granted
);

  c_stale_drop_touched :
  cover property (@(posedge clk) rst_n && advance && |(valid & early_stale));

  c_budget_drop :
  cover property (@(posedge clk) rst_n && advance && |(eligible & ~admitted));

  c_late_drop_two_slots :
  cover property (@(posedge clk) rst_n && advance && |(admitted & far_stale));

  c_late_drop_two_slots_across_shift :
  cover property (@(posedge clk) rst_n && advance && budget_far_shift && |(admitted & far_stale));

  c_late_drop_one_slot :
  cover property (@(posedge clk) rst_n && advance && |(select_admitted & late_stale));

  c_late_drop_one_slot_across_shift :
  cover property (@(posedge clk) rst_n && advance && select_near_shift
      && |(select_admitted & late_stale));

  // A late drop keeps the budget it took, so a later lane that missed it stays out
  c_late_drop_after_budget_drop :
  cover property (@(posedge clk) rst_n && advance && |(admitted & far_stale)
      && |(eligible & ~admitted));

  c_same_slot_drop :
  cover property (@(posedge clk) rst_n && advance && |(left & ~granted));

endmodule

bind cfec_commit_arbiter cfec_cover_commit_arbiter u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .advance          (issue.advance),
    .budget_far_shift (u_budget.budget_far_shift),
    .select_near_shift(u_select.select_near_shift),
    .valid            (u_budget.budget_valid),
    .early_stale      (budget_early_stale),
    .eligible         (u_budget.eligible),
    .admitted         (u_budget.admitted),
    .far_stale        (u_budget.far_stale),
    .select_admitted  (select_admitted),
    .late_stale       (u_select.late_stale),
    .left             (u_select.left),
    .granted          (u_select.granted)
);
