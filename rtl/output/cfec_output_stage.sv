// Output FIFO and AXI4-Stream register, with truncation, drop and reset rules.
module cfec_output_stage
  import cfec_pkg::*;
(
    input logic clk,
    input logic presetn,
    input logic rst_n,
    cfec_axis_if.sink beats,
    input logic upstream_dropped,  // the deframer dropped a beat
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [TDATA_W-1:0] m_axis_tdata,
    output logic [TKEEP_W-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [TUSER_W-1:0] m_axis_tuser,
    cfec_status_if.output_stage status
);

  localparam int DEPTH = OUT_FIFO_DEPTH;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int HELD_W = $clog2(DEPTH + 1);
  localparam int LAST_BITS = FRAME_PAYLOAD_BITS % TDATA_W;

  typedef struct packed {
    logic [TUSER_W-1:0] user;
    logic               last;
    logic               short_keep;  // last beat of a whole frame, keep only its valid bytes
    logic [TDATA_W-1:0] data;
  } entry_t;

  function automatic logic [TKEEP_W-1:0] last_keep();
    logic [TKEEP_W-1:0] keep;
    for (int index = 0; index < TKEEP_W; index++) begin
      keep[index] = LAST_BITS == 0 || 8 * index < LAST_BITS;
    end
    return keep;
  endfunction

  localparam logic [TKEEP_W-1:0] LAST_KEEP = last_keep();

  // The deframer never waits
  assign beats.tready = 1'b1;

  // WRITE RULES
  // Occupancy counts every beat in the stage, the offered one included, as it
  // stood at the start of the clock. A beat accepted at the port in the same
  // clock does not make room for an arriving one.
  logic   [HELD_W-1:0] held;
  logic                awaiting_first;  // after presetn, until a frame's first beat arrives
  logic                dropping;  // the rest of a frame is being dropped
  logic                open_frame;  // the last written beat did not close its frame
  logic                close_pending;  // rst_n cut an open frame, a closing beat is owed

  logic                arrive;
  logic                discard;
  logic                handled;
  logic                close_insert;
  logic                write;
  logic                drop;
  logic                truncate;
  entry_t              write_entry;

  assign arrive = beats.tvalid && rst_n;
  assign close_insert = close_pending && held != HELD_W'(DEPTH);

  // A discarded beat belongs to a frame that is already being dropped, or
  // arrives after presetn before any first beat
  assign discard = arrive && !beats.tfirst && (awaiting_first || dropping);
  assign handled = arrive && !discard;

  always_comb begin
    write = 1'b0;
    drop = discard;
    truncate = 1'b0;
    write_entry = '{
        user: beats.tuser,
        last: beats.tlast,
        short_keep: beats.tkeep != '1,
        data: beats.tdata
    };
    if (close_insert) begin
      write = 1'b1;
      write_entry = '{user: '1, last: 1'b1, short_keep: 1'b0, data: '0};
      drop = arrive;
      truncate = handled;
    end else if (handled) begin
      if (close_pending || held == HELD_W'(DEPTH)) begin
        drop = 1'b1;
        truncate = 1'b1;
      end else if (held == HELD_W'(DEPTH - 1) && !beats.tlast) begin
        write = 1'b1;
        truncate = 1'b1;
        write_entry.last = 1'b1;
        write_entry.user = '1;
      end else begin
        write = 1'b1;
        truncate = beats.tuser[TUSER_TRUNCATED];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      awaiting_first <= 1'b1;
      dropping       <= 1'b0;
      open_frame     <= 1'b0;
      close_pending  <= 1'b0;
    end else begin
      if (arrive && beats.tfirst) begin
        awaiting_first <= 1'b0;
      end

      if (handled) begin
        dropping <= truncate && !beats.tlast;
      end else if (discard && beats.tlast) begin
        dropping <= 1'b0;
      end

      if (write) begin
        open_frame <= !write_entry.last;
      end

      if (close_insert) begin
        close_pending <= 1'b0;
      end else if (!rst_n && open_frame) begin
        close_pending <= 1'b1;
      end
    end
  end

  // FIFO
  logic   [ADDRESS_W-1:0] write_address;
  logic   [ADDRESS_W-1:0] read_address;
  logic   [   HELD_W-1:0] stored;  // entries in the RAM that are not yet read
  logic                   read;
  logic                   read_returning;  // read data is on the RAM output
  entry_t                 read_entry;
  entry_t                 skid_entry;
  logic                   skid_valid;
  logic                   out_valid;
  logic                   pop;
  logic   [          1:0] after_pop;

  assign pop = out_valid && m_axis_tready;
  assign after_pop = 2'(out_valid) + 2'(skid_valid) + 2'(read_returning) - 2'(pop);
  assign read = stored != '0 && after_pop < 2'd2;

  cfec_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .clk          (clk),
      .read_enable  (read),
      .read_address (read_address),
      .read_data    (read_entry),
      .write_enable (write),
      .write_address(write_address),
      .write_data   (write_entry)
  );

  always_ff @(posedge clk) begin
    if (!presetn) begin
      held           <= '0;
      stored         <= '0;
      write_address  <= '0;
      read_address   <= '0;
      read_returning <= 1'b0;
    end else begin
      held           <= held + HELD_W'(write) - HELD_W'(pop);
      stored         <= stored + HELD_W'(write) - HELD_W'(read);
      write_address  <= write_address + ADDRESS_W'(write);
      read_address   <= read_address + ADDRESS_W'(read);
      read_returning <= read;
    end
  end

  // OUTPUT REGISTER AND SKID
  // The skid takes a returning read while the output register is held.
  // tvalid is gated with presetn so that it drops in the first clock of reset.
  entry_t out_entry;
  logic   out_free;

  assign m_axis_tvalid = out_valid && presetn;
  assign out_free = !out_valid || m_axis_tready;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid  <= skid_valid || read_returning;
        skid_valid <= skid_valid && read_returning;
      end else begin
        skid_valid <= skid_valid || read_returning;
      end
    end
  end

  // The flags of the output register are reset, so that tlast, tuser and tkeep
  // are known from the first clock after reset while tvalid is low.
  always_ff @(posedge clk) begin
    if (out_free) begin
      if (skid_valid) begin
        out_entry <= skid_entry;
      end else if (read_returning) begin
        out_entry <= read_entry;
      end
    end
    if (!presetn) begin
      out_entry.last       <= 1'b0;
      out_entry.user       <= '0;
      out_entry.short_keep <= 1'b0;
    end
    if (read_returning && (skid_valid || !out_free)) begin
      skid_entry <= read_entry;
    end
  end

  assign m_axis_tdata = out_entry.data;
  assign m_axis_tkeep = out_entry.short_keep ? LAST_KEEP : '1;
  assign m_axis_tlast = out_entry.last;
  assign m_axis_tuser = out_entry.user;

  // EVENTS
  always_ff @(posedge clk) begin
    if (!presetn) begin
      status.frame_out     <= 1'b0;
      status.truncation    <= 1'b0;
      status.dropped_beats <= '0;
    end else begin
      status.frame_out     <= pop && m_axis_tlast;
      status.truncation    <= truncate;
      status.dropped_beats <= 8'(drop) + 8'(upstream_dropped);
    end
  end

endmodule
