// Simulation model of the ASAP7 fake one-port RAM of 64 words by 25 bits.
module fakeram7_64x25 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [  5:0] addr_in,
    input  [ 24:0] wd_in,
    output [ 24:0] rd_out
);

  fakeram7_model #(
      .DEPTH    (64),
      .WIDTH    (25),
      .ADDRESS_W(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
