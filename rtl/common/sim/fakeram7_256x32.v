// Simulation model of the ASAP7 fake one-port RAM of 256 words by 32 bits.
module fakeram7_256x32 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [  7:0] addr_in,
    input  [ 31:0] wd_in,
    output [ 31:0] rd_out
);

  fakeram7_model #(
      .DEPTH    (256),
      .WIDTH    (32),
      .ADDRESS_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
