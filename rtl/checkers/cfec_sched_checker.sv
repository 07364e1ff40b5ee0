// Assertions bound into the window scheduler: fixed drain latency.
module cfec_sched_checker
  import cfec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       fill_valid,
    input logic [3:0] fill_write_index,
    input logic       drain_start,
    input slot_t      drain_slot
);

  // Drain start is registered one clock after slot 10 of the interval, and
  // slot 0 is the clock after the completing write
  localparam int DRAIN_LATENCY = DECODE_DEPTH + 2;
  localparam int COUNT_W = $clog2(DRAIN_LATENCY + 1);

  // Values sampled before the first reset are not checked. The flag starts
  // from its declared value, since nothing resets it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // BLOCK SEQUENCE
  // Block n after rst_n fills slot n mod 8. When block n completes, block n-6
  // leaves, from slot n+2, if it was ever filled.
  logic               block_done;
  slot_t              filling;
  logic [SLOTS-1:0]   filled;
  logic [COUNT_W-1:0] countdown;  // clocks until the drain of the leaving block
  logic               expect_drain;
  slot_t              expect_slot;

  assign block_done = fill_valid && fill_write_index == 4'(WRITES_PER_BLOCK - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling      <= '0;
      filled       <= '0;
      countdown    <= '0;
      expect_drain <= 1'b0;
      expect_slot  <= '0;
    end else if (block_done) begin
      filling           <= filling + slot_t'(1);
      filled[filling]   <= 1'b1;
      countdown         <= COUNT_W'(DRAIN_LATENCY);
      expect_drain      <= filled[slot_t'(filling+slot_t'(2))];
      expect_slot       <= slot_t'(filling + slot_t'(2));
    end else if (countdown != '0) begin
      countdown <= countdown - COUNT_W'(1);
    end
  end

  // FIXED LATENCY
  // Zero flags, gating, early end and block flags never move the drain
  a_drain_latency_fixed :
  assert property (@(posedge clk)
      !reset_seen || (drain_start == (countdown == COUNT_W'(1) && expect_drain)
      && (!drain_start || drain_slot == expect_slot)))
  else $error("drain start %0b in slot %0d, expected %0b in slot %0d", drain_start, drain_slot,
              countdown == COUNT_W'(1) && expect_drain, expect_slot);

endmodule

bind cfec_sched cfec_sched_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fill_valid      (fill.valid),
    .fill_write_index(fill.write_index),
    .drain_start     (drain_start),
    .drain_slot      (drain_slot)
);
