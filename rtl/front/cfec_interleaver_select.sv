// One-hot select of a row segment among the write patterns of the interleaver.
module cfec_interleaver_select #(
    parameter int TERMS = 2,
    parameter int WIDTH = 1
) (
    input  logic [TERMS-1:0][WIDTH-1:0] terms,
    input  logic [TERMS-1:0]            select,  // one-hot or zero
    output logic [WIDTH-1:0]            out
);

  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      logic [TERMS-1:0] masked;
      for (int term = 0; term < TERMS; term++) begin
        masked[term] = select[term] && terms[term][bit_index];
      end
      out[bit_index] = |masked;
    end
  end

endmodule
