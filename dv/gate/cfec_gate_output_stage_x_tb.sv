// Reset of the synthesized output stage from unknown state, in Icarus on the platform's cell models.
module cfec_gate_output_stage_x_tb;
  timeunit 1ns; timeprecision 1ps;
  import cfec_pkg::*;

  localparam int RESET_CLOCKS = 16;
  localparam int RESET_IDLE_CLOCKS = 4;  // last reset clocks in which tvalid must be low
  localparam int KNOWN_AFTER = 0;  // clocks after the release from which outputs are checked
  localparam int CHECK_CLOCKS = 256;
  localparam int DROPPED_W = 8;

  logic                 clk;
  logic                 rst_n;
  logic                 presetn;

  logic                 beats_tvalid;
  logic [  TDATA_W-1:0] beats_tdata;
  logic [  TKEEP_W-1:0] beats_tkeep;
  logic                 beats_tlast;
  logic [  TUSER_W-1:0] beats_tuser;
  logic                 beats_tfirst;
  logic                 beats_tready;
  logic                 upstream_dropped;

  logic                 m_axis_tvalid;
  logic                 m_axis_tready;
  logic [  TDATA_W-1:0] m_axis_tdata;
  logic [  TKEEP_W-1:0] m_axis_tkeep;
  logic                 m_axis_tlast;
  logic [  TUSER_W-1:0] m_axis_tuser;

  logic                 frame_out;
  logic                 truncation;
  logic [DROPPED_W-1:0] dropped_beats;

  // The netlist flattens the interface ports into escaped names
  cfec_output_stage u_dut (
      .clk                   (clk),
      .presetn               (presetn),
      .rst_n                 (rst_n),
      .\beats.tvalid         (beats_tvalid),
      .\beats.tdata          (beats_tdata),
      .\beats.tkeep          (beats_tkeep),
      .\beats.tlast          (beats_tlast),
      .\beats.tuser          (beats_tuser),
      .\beats.tfirst         (beats_tfirst),
      .\beats.tready         (beats_tready),
      .upstream_dropped      (upstream_dropped),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tready         (m_axis_tready),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tkeep          (m_axis_tkeep),
      .m_axis_tlast          (m_axis_tlast),
      .m_axis_tuser          (m_axis_tuser),
      .\status.frame_out     (frame_out),
      .\status.truncation    (truncation),
      .\status.dropped_beats (dropped_beats)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // CONTROL OUTPUTS
  logic [TKEEP_W+TUSER_W+DROPPED_W+5-1:0] control;
  assign control = {
    beats_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, m_axis_tkeep, frame_out, truncation,
    dropped_beats
  };

  int errors;
  int first_known;

  task automatic report(input string where);
    errors++;
    if (errors <= 20) begin
      $display("%t ERROR: %s: tready %b tvalid %b tlast %b tuser %b tkeep %b status %b %b %b",
               $time, where, beats_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, m_axis_tkeep,
               frame_out, truncation, dropped_beats);
    end
  endtask

  // SEQUENCE
  // Inputs change and outputs are sampled on the falling edge, because the
  // zero-delay cell models give no hold time at the rising edge.
  initial begin
    errors           = 0;
    first_known      = -1;
    rst_n            = 1'b0;
    presetn          = 1'b0;
    beats_tvalid     = 1'b0;
    beats_tdata      = '0;
    beats_tkeep      = '0;
    beats_tlast      = 1'b0;
    beats_tuser      = '0;
    beats_tfirst     = 1'b0;
    upstream_dropped = 1'b0;
    m_axis_tready    = 1'b1;

    // Both resets
    for (int clock = 0; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      if (clock >= RESET_CLOCKS - RESET_IDLE_CLOCKS && m_axis_tvalid !== 1'b0)
        report($sformatf("reset clock %0d, tvalid not low", clock));
    end
    rst_n   = 1'b1;
    presetn = 1'b1;

    // After the release
    for (int clock = 0; clock < CHECK_CLOCKS; clock++) begin
      @(negedge clk);
      if (!$isunknown(control)) begin
        if (first_known < 0) first_known = clock;
      end else if (clock >= KNOWN_AFTER) begin
        report($sformatf("clock %0d after reset, control output unknown", clock));
      end
    end

    $display("control outputs known from clock %0d after reset, checked from %0d for %0d clocks",
             first_known, KNOWN_AFTER, CHECK_CLOCKS);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
