// Simulation model of the ASAP7 fake one-port RAM of 2048 words by 39 bits.
module fakeram7_2048x39 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [ 10:0] addr_in,
    input  [ 38:0] wd_in,
    output [ 38:0] rd_out
);

  fakeram7_model #(
      .DEPTH    (2048),
      .WIDTH    (39),
      .ADDRESS_W(11)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
