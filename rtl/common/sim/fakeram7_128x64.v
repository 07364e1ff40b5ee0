// Simulation model of the ASAP7 fake one-port RAM of 128 words by 64 bits.
module fakeram7_128x64 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [  6:0] addr_in,
    input  [ 63:0] wd_in,
    output [ 63:0] rd_out
);

  fakeram7_model #(
      .DEPTH    (128),
      .WIDTH    (64),
      .ADDRESS_W(7)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
