// Cuamba-FEC receive FEC of one four-core fiber.
module cfec_top
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // Equalized samples
    input logic                            in_valid,
    input logic [CORES*LANES*SAMPLE_W-1:0] in_i,
    input logic [CORES*LANES*SAMPLE_W-1:0] in_q,
    input logic                            enh_strobe,
    input logic [             TRIBS*8-1:0] enh_factor,

    // Payload stream
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,
    output logic [TDATA_W-1:0] m_axis_tdata,
    output logic [TKEEP_W-1:0] m_axis_tkeep,
    output logic               m_axis_tlast,
    output logic [TUSER_W-1:0] m_axis_tuser,

    // Registers
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq
);

  cfec_cfg_if cfg ();
  cfec_status_if status ();
  cfec_quant_if quant[CORES] ();
  cfec_soft_if core_soft[CORES] ();
  cfec_lane_if lanes[CORES] ();
  cfec_deskew_if deskewed ();
  cfec_fill_if fill ();
  cfec_drain_if drain ();
  cfec_block_if block ();
  cfec_axis_if beats ();

  // CHANNEL-QUALITY TRACKER
  logic [TRIBS-1:0][7:0] factors;

  assign factors = enh_factor;

  cfec_tracker u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_i            (in_i),
      .in_q            (in_q),
      .enh_strobe      (enh_strobe),
      .enh_factor      (factors),
      .cfg             (cfg),
      .quant_0         (quant[0]),
      .quant_1         (quant[1]),
      .quant_2         (quant[2]),
      .quant_3         (quant[3]),
      .core_fault      (status.core_fault),
      .fault_entered   (status.fault_entered),
      .noise_var       (status.noise_var),
      .ber_sample_event(status.ber_sample_event),
      .ber_margin_count(status.ber_margin_count),
      .ber_sample_count(status.ber_sample_count)
  );

  // COMBINERS AND ALIGNERS
  for (genvar core = 0; core < CORES; core++) begin : g_core
    localparam int FIRST_BIT = core * LANES * SAMPLE_W;

    cfec_combiner u_combiner (
        .clk        (clk),
        .rst_n      (rst_n),
        .core_enable(cfg.core_enable[core]),
        .in_valid   (in_valid),
        .in_i       (in_i[FIRST_BIT+:LANES*SAMPLE_W]),
        .in_q       (in_q[FIRST_BIT+:LANES*SAMPLE_W]),
        .quant      (quant[core]),
        .cfg        (cfg),
        .soft_out   (core_soft[core])
    );

    cfec_aligner u_aligner (
        .clk        (clk),
        .rst_n      (rst_n),
        .core_enable(cfg.core_enable[core]),
        .cfg        (cfg),
        .soft_in    (core_soft[core]),
        .lane       (lanes[core])
    );

    assign status.lane_locked[core] = lanes[core].locked;
    assign status.lock_lost[core]   = lanes[core].lock_lost;
  end

  // DESKEW AND INTERLEAVER
  cfec_deskew u_deskew (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .lanes         (lanes),
      .out           (deskewed),
      .deskew_synced (status.deskew_synced),
      .skew_overflow (status.skew_overflow),
      .resync        (status.resync),
      .id_alarm      (status.id_alarm),
      .core_id       (status.core_id),
      .frame_boundary(status.frame_boundary)
  );

  cfec_interleaver u_interleaver (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (deskewed),
      .fill (fill)
  );

  // DECODER
  // The activity counts are read by the testbench for the power figures.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ENGINES+1)-1:0] engine_decodes;
  logic [$clog2(FLIP_PORTS+1)-1:0] flip_writes;
  /* verilator lint_on UNUSEDSIGNAL */

  cfec_decoder u_decoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill),
      .cfg           (cfg),
      .drain         (drain),
      .block         (block),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

  // OUTPUT
  logic deframer_dropped;

  cfec_deframer u_deframer (
      .clk         (clk),
      .rst_n       (rst_n),
      .drain       (drain),
      .block       (block),
      .beats       (beats),
      .status      (status),
      .dropped_beat(deframer_dropped)
  );

  cfec_output_stage u_output_stage (
      .clk             (clk),
      .presetn         (presetn),
      .rst_n           (rst_n),
      .beats           (beats),
      .upstream_dropped(deframer_dropped),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .status          (status)
  );

  // REGISTERS
  cfec_regs u_regs (
      .clk    (clk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .cfg    (cfg),
      .status (status),
      .irq    (irq)
  );

endmodule
