// Reset of the synthesized top from unknown state, in Icarus on the platform's cell models.
module cfec_gate_top_x_tb;
  timeunit 1ns; timeprecision 1ps;
  import cfec_pkg::*;

  localparam int RESET_CLOCKS = 16;
  localparam int RESET_IDLE_CLOCKS = 4;  // last reset clocks in which tvalid and pready must be low
  localparam int KNOWN_AFTER = 0;  // clocks after the release from which outputs are checked
  localparam int CHECK_CLOCKS = 256;
  localparam int SAMPLES_W = CORES * LANES * SAMPLE_W;
  localparam int FACTORS_W = TRIBS * 8;

  logic                  clk;
  logic                  rst_n;
  logic                  presetn;

  logic                  in_valid;
  logic [ SAMPLES_W-1:0] in_i;
  logic [ SAMPLES_W-1:0] in_q;
  logic                  enh_strobe;
  logic [ FACTORS_W-1:0] enh_factor;

  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic [   TDATA_W-1:0] m_axis_tdata;
  logic [   TKEEP_W-1:0] m_axis_tkeep;
  logic                  m_axis_tlast;
  logic [   TUSER_W-1:0] m_axis_tuser;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  cfec_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .in_valid     (in_valid),
      .in_i         (in_i),
      .in_q         (in_q),
      .enh_strobe   (enh_strobe),
      .enh_factor   (enh_factor),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // CONTROL OUTPUTS
  // Data outputs (tdata, prdata) may stay unknown while they are not qualified.
  logic [TKEEP_W+TUSER_W+5-1:0] control;
  assign control = {m_axis_tvalid, m_axis_tlast, m_axis_tuser, m_axis_tkeep, pready, pslverr, irq};

  int errors;
  int first_known;
  bit [6:0] unknown_seen;  // tvalid, tlast, tuser, tkeep, pready, pslverr, irq

  function automatic bit [6:0] unknown_now();
    return {
      $isunknown(m_axis_tvalid),
      $isunknown(m_axis_tlast),
      $isunknown(m_axis_tuser),
      $isunknown(m_axis_tkeep),
      $isunknown(pready),
      $isunknown(pslverr),
      $isunknown(irq)
    };
  endfunction

  function automatic string unknown_names(input bit [6:0] mask);
    string names;
    names = "";
    if (mask[6]) names = {names, " tvalid"};
    if (mask[5]) names = {names, " tlast"};
    if (mask[4]) names = {names, " tuser"};
    if (mask[3]) names = {names, " tkeep"};
    if (mask[2]) names = {names, " pready"};
    if (mask[1]) names = {names, " pslverr"};
    if (mask[0]) names = {names, " irq"};
    if (names.len() == 0) names = " none";
    return names;
  endfunction

  task automatic report(input string where);
    errors++;
    if (errors <= 20) begin
      $display("%t ERROR: %s: tvalid %b tlast %b tuser %b tkeep %b pready %b pslverr %b irq %b",
               $time, where, m_axis_tvalid, m_axis_tlast, m_axis_tuser, m_axis_tkeep, pready,
               pslverr, irq);
    end
  endtask

  // SEQUENCE
  // Inputs change and outputs are sampled on the falling edge, because the
  // zero-delay cell models give no hold time at the rising edge.
  initial begin
    errors        = 0;
    first_known   = -1;
    unknown_seen  = '0;
    rst_n         = 1'b0;
    presetn       = 1'b0;
    in_valid      = 1'b0;
    in_i          = '0;
    in_q          = '0;
    enh_strobe    = 1'b0;
    enh_factor    = '0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;

    // Both resets
    for (int clock = 0; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      if (clock >= RESET_CLOCKS - RESET_IDLE_CLOCKS && (m_axis_tvalid !== 1'b0 || pready !== 1'b0))
        report($sformatf("reset clock %0d, tvalid or pready not low", clock));
    end
    rst_n   = 1'b1;
    presetn = 1'b1;

    // After the release
    for (int clock = 0; clock < CHECK_CLOCKS; clock++) begin
      @(negedge clk);
      if (!$isunknown(control)) begin
        if (first_known < 0) first_known = clock;
      end else if (clock >= KNOWN_AFTER) begin
        unknown_seen |= unknown_now();
        report($sformatf("clock %0d after reset, control output unknown", clock));
      end
    end

    $display("control outputs known from clock %0d after reset, checked from %0d for %0d clocks",
             first_known, KNOWN_AFTER, CHECK_CLOCKS);
    $display("outputs unknown on a checked clock:%s", unknown_names(unknown_seen));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
