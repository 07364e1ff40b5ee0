// Assertions bound into the commit arbiter: budget order, limits and port use.
module cfec_commit_arbiter_checker
  import cfec_pkg::*;
#(
    parameter int COUNT_W = 3
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 advance,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0]              eligible,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0]              admitted,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0]              select_admitted,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0]              left,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0]              granted,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] row_needs,
    input logic [     BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] column_needs,
    input logic [FLIP_PORTS-1:0]                                flip_valid
);

  logic started = 1'b0;
  logic [BANKS-1:0][ENGINE_LANES-1:0] reference;
  logic [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] select_row_needs;
  logic [BANKS-1:0][ENGINE_LANES-1:0][COUNT_W-1:0] select_column_needs;
  int granted_flips[BANKS][2];  // flips of the last granted decodes per bank and part
  logic flips_known;  // an issue slot has passed since rst_n
  int port_flips[BANKS][2];

  always @(posedge clk) started <= 1'b1;

  // Lane-order budget, one lane after the other
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      int row_used;
      int column_used;
      row_used = 0;
      column_used = 0;
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        reference[bank][lane] = eligible[bank][lane]
            && row_used + int'(row_needs[bank][lane]) <= COMMIT_BUDGET
            && column_used + int'(column_needs[bank][lane]) <= COMMIT_BUDGET;
        if (reference[bank][lane]) begin
          row_used += int'(row_needs[bank][lane]);
          column_used += int'(column_needs[bank][lane]);
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int part = 0; part < 2; part++) begin
        port_flips[bank][part] = 0;
        for (int index = 0; index < COMMIT_BUDGET; index++) begin
          port_flips[bank][part] += int'(flip_valid[flip_port(bank, part, index)]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flips_known <= 1'b0;
    end else if (advance) begin
      flips_known <= 1'b1;
    end
  end

  // Needs of the select stage, and flips of the granted decodes to meet their
  // ports in the next issue slot
  always_ff @(posedge clk) begin
    if (advance) begin
      select_row_needs <= row_needs;
      select_column_needs <= column_needs;
      for (int bank = 0; bank < BANKS; bank++) begin
        int row_flips;
        int column_flips;
        row_flips = 0;
        column_flips = 0;
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          if (granted[bank][lane]) begin
            row_flips += int'(select_row_needs[bank][lane]);
            column_flips += int'(select_column_needs[bank][lane]);
          end
        end
        granted_flips[bank][FLIP_ROW_PART] <= row_flips;
        granted_flips[bank][FLIP_COLUMN_PART] <= column_flips;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && flips_known && advance) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int part = 0; part < 2; part++) begin
          a_every_flip_on_a_port :
          assert (port_flips[bank][part] == granted_flips[bank][part])
          else
            $error(
                "bank %0d part %0d granted %0d flips and drove %0d ports",
                bank,
                part,
                granted_flips[bank][part],
                port_flips[bank][part]
            );
          a_budget_kept :
          assert (granted_flips[bank][part] <= COMMIT_BUDGET)
          else $error("bank %0d part %0d took %0d flips", bank, part, granted_flips[bank][part]);
        end
      end
    end
  end

  a_budget_in_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n || !started) admitted == reference)
  else $error("budget admitted %h, lane order gives %h", admitted, reference);

  a_late_drops_after_budget :
  assert property (@(posedge clk) disable iff (!rst_n || !started) (left & ~select_admitted) == '0)
  else $error("a decode passed the late stale rule without passing the budget");

  a_granted_were_left :
  assert property (@(posedge clk) disable iff (!rst_n || !started) (granted & ~left) == '0)
  else $error("a decode was granted after a stale or budget drop");

  a_no_commit_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |-> flip_valid == '0)
  else $error("flip ports driven outside an issue slot");

endmodule

bind cfec_commit_arbiter cfec_commit_arbiter_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .advance        (issue.advance),
    .eligible       (u_budget.eligible),
    .admitted       (u_budget.admitted),
    .select_admitted(select_admitted),
    .left           (u_select.left),
    .granted        (u_select.granted),
    .row_needs      (budget_row_needs),
    .column_needs   (budget_column_needs),
    .flip_valid     (flips.valid)
);
