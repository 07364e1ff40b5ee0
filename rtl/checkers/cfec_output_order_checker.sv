// Assertions bound into the output stage: beat order, frame ends and drop rules.
module cfec_output_order_checker
  import cfec_pkg::*;
#(
    parameter  int DEPTH     = OUT_FIFO_DEPTH,
    parameter  int ENTRY_W   = TDATA_W + TUSER_W + 2,
    localparam int HELD_W    = $clog2(DEPTH + 1),
    localparam int ADDRESS_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic presetn,
    input logic rst_n,

    input logic               beat_valid,
    input logic               beat_first,
    input logic               beat_last,
    input logic [TDATA_W-1:0] beat_data,
    input logic [TUSER_W-1:0] beat_user,
    input logic               pick,         // watch the beat written in this clock

    input logic               write,
    input logic               close_insert,
    input logic [TDATA_W-1:0] write_data,
    input logic               write_last,
    input logic [TUSER_W-1:0] write_user,
    input logic [ENTRY_W-1:0] write_word,

    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic [TDATA_W-1:0] m_axis_tdata,
    input logic               m_axis_tlast,
    input logic [TUSER_W-1:0] m_axis_tuser,

    // Stage state, for the induction
    input logic [   HELD_W-1:0] held,
    input logic [   HELD_W-1:0] stored,
    input logic [ADDRESS_W-1:0] read_address,
    input logic [ADDRESS_W-1:0] write_address,
    input logic                 out_valid,
    input logic                 skid_valid,
    input logic                 read_returning,
    input logic [  ENTRY_W-1:0] out_word,
    input logic [  ENTRY_W-1:0] skid_word,
    input logic [  ENTRY_W-1:0] read_word,
    input logic [  ENTRY_W-1:0] ram_words     [DEPTH],
    input logic                 awaiting_first,
    input logic                 dropping,
    input logic                 open_frame,
    input logic                 close_pending
);

  // Values sampled before the first presetn are not checked. The flag starts
  // from its declared value, since nothing resets it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!presetn) reset_seen <= 1'b1;
  end

  // RULES OF THE SPECIFICATION
  logic              arrive;
  logic              accepted;
  logic              plain_write;  // the arriving beat itself is written
  logic              keep_beat;
  logic              at_last_room;
  logic              beat_cut;
  logic [HELD_W-1:0] count;  // beats written and not yet accepted
  logic              closed;  // the last written beat had tlast, or none since presetn
  logic              new_frame;  // a first beat arrived since the last write
  logic              owed;  // a closing beat is owed for a frame cut by rst_n
  logic              awaiting;  // no first beat since presetn
  logic              cut;  // the arriving frame has lost a beat or been closed early

  assign arrive = beat_valid && rst_n;
  assign accepted = m_axis_tvalid && m_axis_tready;
  assign plain_write = write && !close_insert;
  assign at_last_room = count == HELD_W'(DEPTH - 1);
  assign keep_beat = arrive && !owed && !((awaiting || cut) && !beat_first)
      && count < HELD_W'(DEPTH);
  assign beat_cut = !plain_write || (write_last && !beat_last);

  always_ff @(posedge clk) begin
    if (!presetn) begin
      count     <= '0;
      closed    <= 1'b1;
      new_frame <= 1'b0;
      owed      <= 1'b0;
      awaiting  <= 1'b1;
      cut       <= 1'b0;
    end else begin
      count <= count + HELD_W'(write) - HELD_W'(accepted);

      if (write) begin
        closed <= write_last;
      end

      if (plain_write) begin
        new_frame <= 1'b0;
      end else if (arrive && beat_first) begin
        new_frame <= 1'b1;
      end

      if (write && close_insert) begin
        owed <= 1'b0;
      end else if (!rst_n && !closed) begin
        owed <= 1'b1;
      end

      if (arrive && beat_first) begin
        awaiting <= 1'b0;
      end

      if (arrive && !(awaiting && !beat_first)) begin
        cut <= ((cut && !beat_first) || beat_cut) && !beat_last;
      end
    end
  end

  // Every beat the rules keep is written as it came, with tlast and both
  // tuser bits set when it arrives with room for one beat only
  a_beat_kept :
  assert property (@(posedge clk)
      !reset_seen || (plain_write == keep_beat && (!keep_beat || (write_data == beat_data
      && write_last == (beat_last || at_last_room)
      && write_user == ((at_last_room && !beat_last) ? '1 : beat_user)))))
  else $error("arriving beat written %0b, the rules give %0b", plain_write, keep_beat);

  // Frames are written whole or closed once, and a closing beat follows rst_n
  // only when a frame was open
  a_frame_one_last :
  assert property (@(posedge clk)
      !reset_seen || !write || (close_insert ? (owed && !closed && write_last)
      : (!owed && (beat_first ? closed : (!closed && !new_frame)))))
  else $error("written beat breaks the frame order (first %0b, closed %0b, close %0b)",
              beat_first, closed, close_insert);

  // WATCHED BEAT
  // A beat picked at its write must leave as the beat after all those written
  // before it, with its own data and flags.
  logic               watching;
  logic [ HELD_W-1:0] ahead;
  logic [ENTRY_W-1:0] watched_word;  // fields in the stage's order: user, last, short keep, data
  logic [TDATA_W-1:0] watched_data;
  logic               watched_last;
  logic [TUSER_W-1:0] watched_user;

  assign watched_data = watched_word[TDATA_W-1:0];
  assign watched_last = watched_word[TDATA_W+1];
  assign watched_user = watched_word[TDATA_W+2+:TUSER_W];

  always_ff @(posedge clk) begin
    if (!presetn) begin
      watching <= 1'b0;
      ahead    <= '0;
    end else if (watching) begin
      if (accepted) begin
        watching <= ahead != '0;
        ahead    <= ahead - HELD_W'(1);
      end
    end else if (write && pick) begin
      watching     <= 1'b1;
      ahead        <= count - HELD_W'(accepted);
      watched_word <= write_word;
    end
  end

  a_fifo_order :
  assert property (@(posedge clk)
      !reset_seen || !(watching && ahead == '0 && accepted) || (m_axis_tdata == watched_data
      && m_axis_tlast == watched_last && m_axis_tuser == watched_user))
  else $error("beat left out of order or changed");

  a_watched_inside :
  assert property (@(posedge clk) !reset_seen || !watching || ahead < count)
  else $error("watched beat lost from the stage");

  // STAGE STATE
  // These tie the model to the stage registers and hold by construction.
  // They are asserted so that the induction never starts from a state the
  // stage cannot reach.
  localparam int OUT_PLACE = 0;
  localparam int SKID_PLACE = 1;
  localparam int READ_PLACE = 2;
  localparam int RAM_PLACE = 3;

  logic [HELD_W-1:0] registers;
  int                place;
  logic [ENTRY_W-1:0] watched_place_word;

  always_comb begin
    registers = HELD_W'(out_valid) + HELD_W'(skid_valid) + HELD_W'(read_returning);
    if (ahead >= registers) place = RAM_PLACE;
    else if (ahead == '0 && out_valid) place = OUT_PLACE;
    else if (ahead == HELD_W'(1) && skid_valid) place = SKID_PLACE;
    else place = READ_PLACE;
    case (place)
      OUT_PLACE: watched_place_word = out_word;
      SKID_PLACE: watched_place_word = skid_word;
      READ_PLACE: watched_place_word = read_word;
      default:
      watched_place_word = ram_words[ADDRESS_W'(read_address + ADDRESS_W'(ahead - registers))];
    endcase
  end

  a_stage_state :
  assert property (@(posedge clk)
      !reset_seen || (count == held && stored + registers == held && stored <= held
      && count <= HELD_W'(DEPTH)
      && write_address == ADDRESS_W'(read_address + ADDRESS_W'(stored))
      && registers <= HELD_W'(2) && (!skid_valid || out_valid) && owed == close_pending && closed == !open_frame
      && awaiting == awaiting_first && cut == dropping && !(awaiting && cut)))
  else $error("output stage state differs from its model");

  // The deframer sends each frame from its first beat to its last, and rst_n
  // ends the frame it had open
  logic input_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_open <= 1'b0;
    end else if (beat_valid) begin
      input_open <= !beat_last;
    end
  end

  // The proofs take the deframer's frame order as given, and simulation
  // checks it
`ifdef CFEC_FORMAL
  m_deframer_frames :
  assume property (@(posedge clk) !(beat_valid && rst_n) || beat_first == !input_open);

  m_deframer_truncation :
  assume property (@(posedge clk) !beat_valid || !beat_user[TUSER_TRUNCATED] || beat_last);
`else
  a_deframer_frames :
  assert property (@(posedge clk) !reset_seen || !(beat_valid && rst_n) || beat_first == !input_open)
  else $error("deframer beat with first %0b while a frame is %0s", beat_first,
              input_open ? "open" : "closed");

  a_deframer_truncation :
  assert property (@(posedge clk)
      !reset_seen || !beat_valid || !beat_user[TUSER_TRUNCATED] || beat_last)
  else $error("deframer truncation flag without tlast");
`endif

  a_frame_state :
  assert property (@(posedge clk)
      !reset_seen || ((input_open || owed || closed) && (count != HELD_W'(DEPTH) || closed)
      && (!awaiting || (closed && !owed && !new_frame)) && (!(cut || new_frame) || closed || owed)
      && !(owed && closed)
      && (!input_open || cut || (!new_frame && (awaiting || (!owed && !closed))))))
  else $error("open frame state differs from its model");

  a_watched_stored :
  assert property (@(posedge clk) !reset_seen || !watching || watched_place_word == watched_word)
  else $error("watched beat changed inside the stage");

endmodule

bind cfec_output_stage cfec_output_order_checker #(
    .ENTRY_W($bits(entry_t))
) u_order_checker (
    .clk           (clk),
    .presetn       (presetn),
    .rst_n         (rst_n),
    .beat_valid    (beats.tvalid),
    .beat_first    (beats.tfirst),
    .beat_last     (beats.tlast),
    .beat_data     (beats.tdata),
    .beat_user     (beats.tuser),
    .pick          (beats.tdata[0]),
    .write         (write),
    .close_insert  (close_insert),
    .write_data    (write_entry.data),
    .write_last    (write_entry.last),
    .write_user    (write_entry.user),
    .write_word    (write_entry),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .held          (held),
    .stored        (stored),
    .read_address  (read_address),
    .write_address (write_address),
    .out_valid     (out_valid),
    .skid_valid    (skid_valid),
    .read_returning(read_returning),
    .out_word      (out_entry),
    .skid_word     (skid_entry),
    .read_word     (read_entry),
    .ram_words     (u_ram.g_flops.memory),
    .awaiting_first(awaiting_first),
    .dropping      (dropping),
    .open_frame    (open_frame),
    .close_pending (close_pending)
);
