// Cover points of the erasure and stopped-core paths of one combiner.
module cfec_cover_combiner
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic clock_enable,
    input logic out_valid,
    input logic out_erased,
    input logic capture_valid,
    input logic capture_silent,
    input logic set_erase,
    input logic modulation
);

  c_erased_word :
  cover property (@(posedge clk) rst_n && out_valid && out_erased);

  c_silent_word :
  cover property (@(posedge clk) rst_n && capture_valid && capture_silent && !set_erase);

  c_qam_word :
  cover property (@(posedge clk) rst_n && out_valid && modulation == MOD_16QAM);

  c_core_clock_stopped :
  cover property (@(posedge clk) rst_n && in_valid && !clock_enable);

endmodule

bind cfec_combiner cfec_cover_combiner u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .clock_enable  (clock_enable),
    .out_valid     (soft_out.valid),
    .out_erased    (soft_out.erased),
    .capture_valid (capture_valid),
    .capture_silent(capture_silent),
    .set_erase     (quant.erase),
    .modulation    (cfg.modulation)
);
