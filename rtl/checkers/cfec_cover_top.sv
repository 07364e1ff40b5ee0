// Cover points of the corner cases seen at the top level.
module cfec_cover_top
  import cfec_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    presetn,
    input logic                    psel,
    input logic                    penable,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [TUSER_W-1:0]      m_axis_tuser,
    input logic                    deskew_synced,
    input logic [  CORES-1:0]      lock_lost,
    input logic [  CORES-1:0]      fault_entered,
    input logic [  CORES-1:0]      logical_mapped,
    input logic [  CORES-1:0][1:0] logical_source,
    input logic                    modulation,
    input logic [  CORES-1:0]      core_enable
);

  logic beat;
  logic [CORES-1:0] swapped;

  assign beat = m_axis_tvalid && m_axis_tready;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      swapped[core] = logical_mapped[core] && logical_source[core] != 2'(core);
    end
  end

  // FRONT END UNDER TRAFFIC
  c_core_dies_mid_frame :
  cover property (@(posedge clk) rst_n && deskew_synced && |fault_entered);

  c_lock_lost_in_traffic :
  cover property (@(posedge clk) rst_n && deskew_synced && |(lock_lost & core_enable));

  c_cores_swapped :
  cover property (@(posedge clk) rst_n && deskew_synced && |swapped);

  // The active set changes one clock after the load
  c_modulation_change_in_traffic :
  cover property (@(posedge clk) rst_n && presetn && $past(
      deskew_synced
  ) && modulation != $past(
      modulation
  ));

  c_core_count_change_in_traffic :
  cover property (@(posedge clk) rst_n && presetn && $past(
      deskew_synced
  ) && core_enable != $past(
      core_enable
  ));

  c_three_core_traffic :
  cover property (@(posedge clk) rst_n && deskew_synced && $countones(core_enable) == 3);

  c_qam_traffic :
  cover property (@(posedge clk) rst_n && deskew_synced && modulation == MOD_16QAM);

  // OUTPUT FLAGS
  c_flagged_beat :
  cover property (@(posedge clk) presetn && beat && m_axis_tuser[TUSER_FLAGGED]);

  c_truncated_beat :
  cover property (@(posedge clk) presetn && beat && m_axis_tuser[TUSER_TRUNCATED]);

  // RESETS
  c_datapath_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && presetn && $past(deskew_synced));

  c_interface_reset_in_traffic :
  cover property (@(posedge clk) !presetn && $past(presetn) && rst_n && $past(deskew_synced));

  c_apb_after_interface_reset :
  cover property (@(posedge clk) presetn && !$past(presetn) && psel && !penable);

  c_apb_after_datapath_reset :
  cover property (@(posedge clk) presetn && rst_n && !$past(rst_n) && psel && !penable);

endmodule

bind cfec_top cfec_cover_top u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .psel          (psel),
    .penable       (penable),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tuser  (m_axis_tuser),
    .deskew_synced (status.deskew_synced),
    .lock_lost     (status.lock_lost),
    .fault_entered (status.fault_entered),
    .logical_mapped(u_deskew.logical_mapped),
    .logical_source(u_deskew.logical_source),
    .modulation    (cfg.modulation),
    .core_enable   (cfg.core_enable)
);
