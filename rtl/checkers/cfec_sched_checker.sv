// Assertions bound into the window scheduler: shift rule, interval length and fixed drain latency.
module cfec_sched_checker
  import cfec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       fill_valid,
    input logic [3:0] fill_write_index,
    input logic       fill_flush,
    input logic       fill_discontinuity,
    input logic       forced_shift,
    input logic       advance,
    input logic [3:0] slot_index,
    input logic [BANKS-1:0] bank_read,
    input logic [BANKS-1:0] bank_clock_enable,
    input logic       drain_start,
    input slot_t      drain_slot,
    input logic       drain_flagged
);

  // Drain start is registered in the clock after the retirement slot, and
  // slot 0 is the clock after the shift decision
  localparam int DRAIN_LATENCY = RETIRE_SLOT + 2;
  localparam int COUNT_W = $clog2(DRAIN_LATENCY + 1);
  localparam int SINCE_W = $clog2(ISSUE_SLOTS + 1);
  localparam int LAST_SLOT = ISSUE_SLOTS - 1;

  // Values sampled before the first reset are not checked. The flag starts
  // from its declared value, since nothing resets it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // SHIFT MODEL
  // A block's completing write makes a shift. While the window flushes, from
  // the flush strobe to the next first write, a clock without a write in which
  // slot 15 is issued or that comes after it makes a forced shift.
  logic               block_done;
  logic               first_write;
  logic               block_open;  // a block has had its first write but not its last
  logic               flushing;
  logic [SINCE_W-1:0] since_shift;  // slot of this clock, ISSUE_SLOTS once past them
  logic               expect_forced;
  logic               expect_shift;

  assign block_done = fill_valid && fill_write_index == 4'(WRITES_PER_BLOCK - 1);
  assign first_write = fill_valid && fill_write_index == '0;
  assign expect_forced = (flushing || fill_flush) && !fill_valid
      && since_shift >= SINCE_W'(LAST_SLOT);
  assign expect_shift = block_done || expect_forced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open  <= 1'b0;
      flushing    <= 1'b0;
      since_shift <= SINCE_W'(ISSUE_SLOTS);
    end else begin
      if (block_done) begin
        block_open <= 1'b0;
      end else if (first_write) begin
        block_open <= 1'b1;
      end

      if (first_write) begin
        flushing <= 1'b0;
      end else if (fill_flush) begin
        flushing <= 1'b1;
      end

      if (expect_shift) begin
        since_shift <= '0;
      end else if (since_shift != SINCE_W'(ISSUE_SLOTS)) begin
        since_shift <= since_shift + SINCE_W'(1);
      end
    end
  end

  // The strobe comes between blocks, in a clock without a write
  a_flush_between_blocks :
  assert property (@(posedge clk) !reset_seen || !rst_n || !fill_flush
      || (!fill_valid && !block_open))
  else $error("flush strobe with a write or inside a block");

  a_forced_shift_rule :
  assert property (@(posedge clk) !reset_seen || !rst_n || forced_shift == expect_forced)
  else $error("forced shift %0b, expected %0b", forced_shift, expect_forced);

  // A forced shift takes no write and never comes after the first write of a
  // block, because the flush ends there
  a_forced_shift_without_write :
  assert property (@(posedge clk) !reset_seen || !rst_n || !forced_shift
      || (!fill_valid && !block_open))
  else $error("forced shift with a write or inside a block");

  // Every interval has its 16 slots in the 16 clocks from its shift clock
  a_interval_slots :
  assert property (@(posedge clk) !reset_seen || !rst_n || !block_done
      || since_shift >= SINCE_W'(LAST_SLOT))
  else $error("block completed in slot %0d of its interval", since_shift);

  a_slots_consecutive :
  assert property (@(posedge clk) !reset_seen || !rst_n
      || (advance == (since_shift < SINCE_W'(ISSUE_SLOTS))
          && (!advance || slot_index == since_shift[3:0])))
  else $error("issue slot %0d (advance %0b) in clock %0d of the interval", slot_index, advance,
              since_shift);

  // CLOCK ENABLES
  // The enable is registered, so it must already be open in every read slot.
  // A bank gated for a whole interval has an idle pipeline and nothing else
  // would open its clock for the slot 0 read.
  a_enable_leads_read :
  assert property (@(posedge clk) !reset_seen || !rst_n || !advance
      || (bank_read & ~bank_clock_enable) == '0)
  else $error("bank reads %b with clock enables %b", bank_read, bank_clock_enable);

  // BLOCK SEQUENCE
  // Block n after rst_n fills slot n mod 8, and a forced shift leaves the slot
  // it passes over empty. At every shift, the slot two ahead of the filling
  // slot leaves, and it drains if it holds a block.
  slot_t              filling;
  logic [SLOTS-1:0]   filled;
  logic [SLOTS-1:0]   started;  // start-marked block or empty slot
  logic               first_block;
  logic [COUNT_W-1:0] countdown;  // clocks until the drain of the leaving block
  logic               expect_drain;
  logic               expect_flag;  // the slot after the leaving block is start-marked
  slot_t              expect_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling      <= '0;
      filled       <= '0;
      started      <= '0;
      first_block  <= 1'b1;
      countdown    <= '0;
      expect_drain <= 1'b0;
      expect_flag  <= 1'b0;
      expect_slot  <= '0;
    end else begin
      if (first_write) begin
        started[filling] <= first_block || fill_discontinuity;
        first_block <= 1'b0;
      end else if (fill_valid && fill_discontinuity) begin
        started[filling] <= 1'b1;
      end

      if (expect_shift) begin
        filling         <= filling + slot_t'(1);
        filled[filling] <= block_done;
        countdown       <= COUNT_W'(DRAIN_LATENCY);
        expect_drain    <= filled[slot_t'(filling+slot_t'(2))];
        expect_flag     <= started[slot_t'(filling+slot_t'(3))];
        expect_slot     <= slot_t'(filling + slot_t'(2));
        if (!block_done) begin
          started[filling] <= 1'b1;
        end
      end else if (countdown != '0) begin
        countdown <= countdown - COUNT_W'(1);
      end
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

  // A block before a start mark or an empty slot leaves flagged, because its
  // column pair was never checked
  a_flag_before_gap :
  assert property (@(posedge clk) !reset_seen || !drain_start || !expect_flag || drain_flagged)
  else $error("block in slot %0d leaves unflagged before a start-marked slot", drain_slot);

endmodule

bind cfec_sched cfec_sched_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .fill_valid      (fill.valid),
    .fill_write_index(fill.write_index),
    .fill_flush      (fill.flush),
    .fill_discontinuity(fill.discontinuity),
    .forced_shift    (forced_shift),
    .advance         (issue.advance),
    .slot_index      (issue.slot_index),
    .bank_read       (issue.bank_read),
    .bank_clock_enable(bank_clock_enable),
    .drain_start     (drain_start),
    .drain_slot      (drain_slot),
    .drain_flagged   (drain_flagged)
);
