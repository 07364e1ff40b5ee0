// Cover points of the register requests that meet in one clock.
module cfec_cover_regs (
    input logic       clk,
    input logic       presetn,
    input logic       psel,
    input logic       penable,
    input logic       pslverr,
    input logic [3:0] pstrb,
    input logic       write_access,
    input logic       config_select,
    input logic       apply_write,
    input logic       apply_pending,
    input logic       apply_load,
    input logic [7:0] irq_clear,
    input logic [7:0] irq_event,
    input logic       snapshot,
    input logic       snapshot_clear,
    input logic       block_decoded,
    input logic       counter_event,
    input logic       resync_write
);

  // SHADOW AND APPLY
  c_apply_while_pending :
  cover property (@(posedge clk) presetn && apply_write && apply_pending && !apply_load);

  c_shadow_write_at_load :
  cover property (@(posedge clk) presetn && write_access && config_select && apply_load);

  // INTERRUPTS AND COUNTERS
  c_irq_clear_with_event :
  cover property (@(posedge clk) presetn && |(irq_clear & irq_event));

  c_snapshot_clear_with_event :
  cover property (@(posedge clk) presetn && snapshot_clear && counter_event);

  c_snapshot_with_block :
  cover property (@(posedge clk) presetn && snapshot && !snapshot_clear && block_decoded);

  // ACCESSES
  c_unmapped_access :
  cover property (@(posedge clk) presetn && psel && penable && pslverr);

  c_partial_strobe_write :
  cover property (@(posedge clk) presetn && write_access && pstrb != 4'hF && pstrb != 4'h0);

  c_resync_write :
  cover property (@(posedge clk) presetn && resync_write);

endmodule

bind cfec_regs cfec_cover_regs u_cover (
    .clk(clk),
    .presetn(presetn),
    .psel(psel),
    .penable(penable),
    .pslverr(pslverr),
    .pstrb(pstrb),
    .write_access(write_access),
    .config_select(config_select),
    .apply_write(apply_write),
    .apply_pending(apply_pending),
    .apply_load(apply_load),
    .irq_clear(irq_clear),
    .irq_event(irq_event),
    .snapshot(snapshot),
    .snapshot_clear(snapshot_clear),
    .block_decoded(status.block_decoded),
    .counter_event (|pulses || status.ber_sample_event || |status.corrected_ones
        || |status.corrected_zeros || |status.dropped_beats),
    .resync_write(write_ctrl && write_bits[1])
);
