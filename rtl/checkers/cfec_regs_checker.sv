// Assertions bound into the register block.
module cfec_regs_checker
  import cfec_pkg::*;
(
    input logic                  clk,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,
    input logic                  apply_pending,
    input logic                  apply_load,
    input logic                  apply_done
);

  // Values sampled at the first edge predate any reset, so checks start one
  // clock later.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // REQUESTER
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!started || !presetn) penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!started || !presetn) psel && penable |-> $stable(
      {paddr, pwrite}
  ))
  else $error("transfer changed between setup and access");

  // A read leaves pwdata free, so only writes hold their data
  a_write_data_stable :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    psel && penable && pwrite |-> $stable(
      {pwdata, pstrb}
  ))
  else $error("write data changed between setup and access");

  // COMPLETER
  a_not_ready_in_reset :
  assert property (@(posedge clk) disable iff (!started) !presetn |-> !pready)
  else $error("pready high in presetn");

  a_response_known :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    psel && penable |-> !$isunknown(
      {pready, pslverr, prdata, irq}
  ))
  else $error("APB response unknown");

  // APPLY
  a_load_only_pending :
  assert property (@(posedge clk) disable iff (!started || !presetn)
    apply_load |-> apply_pending && apply_done)
  else $error("active set loaded with no apply pending");

  a_done_is_load :
  assert property (@(posedge clk) disable iff (!started || !presetn) apply_done |-> apply_load)
  else $error("apply done without a load");

endmodule

bind cfec_regs cfec_regs_checker u_checker (
    .clk          (clk),
    .presetn      (presetn),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .apply_pending(cfg.apply_pending),
    .apply_load   (cfg.apply_load),
    .apply_done   (status.apply_done)
);
