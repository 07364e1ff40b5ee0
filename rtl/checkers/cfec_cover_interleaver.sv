// Cover points of the row-write marks and the three-core gearbox.
module cfec_cover_interleaver (
    input logic clk,
    input logic rst_n,
    input logic write,
    input logic three_core,
    input logic frame_start,
    input logic erased,
    input logic discontinuity,
    input logic frame_missed,
    input logic last_write,
    input logic flush_wanted,
    input logic frame_closed,
    input logic resync
);

  c_three_core_write :
  cover property (@(posedge clk) rst_n && write && three_core);

  c_erased_write :
  cover property (@(posedge clk) rst_n && write && erased);

  c_discontinuity_write :
  cover property (@(posedge clk) rst_n && write && frame_start && discontinuity);

  c_missed_three_core_write :
  cover property (@(posedge clk) rst_n && write && frame_missed && three_core);

  // FLUSH
  c_flush_after_write :
  cover property (@(posedge clk) rst_n && write && last_write && (flush_wanted || resync));

  c_flush_after_decision :
  cover property (@(posedge clk) rst_n && resync && frame_closed);

endmodule

bind cfec_interleaver cfec_cover_interleaver u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .write        (fill.valid),
    .three_core   (write_three_core),
    .frame_start  (fill.frame_start),
    .erased       (fill.erased),
    .discontinuity(fill.discontinuity),
    .frame_missed (fill.frame_missed),
    .last_write   (last_write),
    .flush_wanted (flush_wanted),
    .frame_closed (frame_closed),
    .resync       (in.resync)
);
