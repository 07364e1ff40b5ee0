// One syndrome entry with its two touched flags.
module cfec_synd_store_entry
  import cfec_pkg::*;
#(
    localparam int UPDATES = 1 + 2 * COMMIT_BUDGET
) (
    input logic clk,
    input logic rst_n,

    input logic  [UPDATES-1:0] update_hits,       // own update first, then the crossing ports
    input synd_t [UPDATES-1:0] update_syndromes,
    input synd_t               fill_syndrome,
    input logic                clear,
    input logic  [        1:0] touched_clear,     // per parity of the read slot

    output synd_t       syndrome,
    output logic  [1:0] touched
);

  // UPDATE SUM
  synd_t [UPDATES-1:0] masked;
  synd_t update;
  logic hit;

  always_comb begin
    for (int source = 0; source < UPDATES; source++) begin
      masked[source] = update_hits[source] ? update_syndromes[source] : '0;
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < SYND_W; bit_index++) begin
      logic [UPDATES-1:0] column;
      for (int source = 0; source < UPDATES; source++) begin
        column[source] = masked[source][bit_index];
      end
      update[bit_index] = ^column;
    end
  end

  assign hit = |update_hits;

  // SYNDROME
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      syndrome <= '0;
    end else begin
      syndrome <= syndrome ^ update ^ fill_syndrome;
    end
  end

  // TOUCHED FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched <= '0;
    end else begin
      touched <= (touched | {2{hit}}) & ~touched_clear;
    end
  end

endmodule
