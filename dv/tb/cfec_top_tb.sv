module cfec_top_tb;
  import cfec_pkg::*;
  import cfec_tb_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int RESET_CLOCKS = 8;
  localparam int IDLE_LIMIT = 4000;  // clocks without a beat once the stream has started
  localparam int START_LIMIT = 6000;  // clocks to the first beat after a datapath reset
  localparam int DRAIN_CLOCKS = 3000;
  localparam int ACTIVITY_START_FRAMES = 6;  // past the flagged frames of the start

  // REGISTER MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_CFG_MODE = 12'h010;
  localparam logic [11:0] ADDR_CFG_ALIGN = 12'h014;
  localparam logic [11:0] ADDR_CFG_DESKEW = 12'h018;
  localparam logic [11:0] ADDR_CFG_QUANT = 12'h01C;
  localparam logic [11:0] ADDR_CFG_FAULT = 12'h020;
  localparam logic [11:0] ADDR_IRQ_RAW = 12'h080;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h084;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h088;
  localparam logic [11:0] ADDR_CORR_ONES = 12'h100;
  localparam logic [11:0] ADDR_CORR_ZEROS = 12'h120;
  localparam logic [11:0] ADDR_BLOCKS_DECODED = 12'h140;
  localparam logic [11:0] ADDR_BLOCKS_UNCORRECTABLE = 12'h148;
  localparam logic [11:0] ADDR_SKEW_OVERFLOWS = 12'h150;
  localparam logic [11:0] ADDR_RESYNCS = 12'h158;
  localparam logic [11:0] ADDR_OUT_TRUNCATIONS = 12'h160;
  localparam logic [11:0] ADDR_OUT_DROPPED_BEATS = 12'h168;
  localparam logic [11:0] ADDR_FRAMES_OUT = 12'h170;
  localparam logic [31:0] CTRL_APPLY = 32'h1;
  localparam logic [31:0] CTRL_RESYNC = 32'h2;
  localparam logic [31:0] CTRL_SNAPSHOT = 32'h4;
  localparam logic [31:0] STATUS_APPLY_PENDING = 32'h1;

  logic                  clk;
  logic                  rst_n;
  logic                  presetn;

  logic                  in_valid;
  logic [ SAMPLES_W-1:0] in_i;
  logic [ SAMPLES_W-1:0] in_q;
  logic                  enh_strobe;
  logic [ FACTORS_W-1:0] enh_factor;

  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic [   TDATA_W-1:0] m_axis_tdata;
  logic [   TKEEP_W-1:0] m_axis_tkeep;
  logic                  m_axis_tlast;
  logic [   TUSER_W-1:0] m_axis_tuser;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  cfec_apb_driver u_apb (.*);

  cfec_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .in_valid     (in_valid),
      .in_i         (in_i),
      .in_q         (in_q),
      .enh_strobe   (enh_strobe),
      .enh_factor   (enh_factor),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  cfec_scoreboard scoreboard;
  longint         clock_count;
  int             errors;
  bit             datapath_hold;  // sequence request to hold rst_n low
  bit             model_rst_n;
  bit             model_presetn;
  bit             presetn_notice;  // presetn falls FRONT_DEPTH clocks after this is set
  bit             model_notice;
  int             backpressure_percent;
  longint         tready_low_clock;
  longint         tready_low_clocks;
  longint         run_clocks;
  int             frame_clocks;  // frame length of the case's first core count
  longint         last_beat_clock;
  longint         stream_start_clock;
  longint         frames_with_tlast;
  bit             model_open;

  function automatic void fail(string text);
    errors++;
    $display("%t ERROR: %s", $time, text);
  endfunction

  // IDLE CLOCKS AT AN APPLY'S BOUNDARY
  // The case key apply_idle_clocks holds the input idle for that many clocks
  // right after the last valid word of the frame at whose boundary the first
  // apply loads, so that they fall between that boundary and the read time.
  // The run fails unless the model loads the apply at that boundary and reads
  // the next frame at the first valid word after them.
  typedef enum {
    IDLE_WAITING,
    IDLE_RUNNING,
    IDLE_PLACED
  } idle_state_e;

  int          idle_clocks;
  int          idle_left;
  idle_state_e idle_state;
  int          idle_port_run;  // idle clocks the ports saw before the read time
  int          idle_port_count;

  function automatic void place_idle_clocks(bit valid);
    int frame;
    frame = int'(cfec_dpi_case("apply_frame"));
    if (idle_state == IDLE_WAITING) begin
      if (valid && cfec_dpi_next_boundary() >= 0 &&
          cfec_dpi_next_boundary() == cfec_dpi_valid_clock() && cfec_dpi_next_frame() == frame &&
          cfec_dpi_apply_pending() != 0) begin
        idle_left  <= idle_clocks;
        idle_state <= IDLE_RUNNING;
        $display("%t %0d idle clocks after the last valid word before frame %0d", $time,
                 idle_clocks, frame);
      end
    end else if (idle_state == IDLE_RUNNING && valid) begin
      if (cfec_dpi_apply_pending() != 0 || cfec_dpi_next_frame() != frame + 1) begin
        fail($sformatf("the idle clocks did not end at the read time of frame %0d with the apply loaded",
                       frame));
      end
      idle_state <= IDLE_PLACED;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || in_valid) begin
      if (idle_state == IDLE_PLACED && idle_port_run < 0 && in_valid) idle_port_run <= idle_port_count;
      idle_port_count <= 0;
    end else begin
      idle_port_count <= idle_port_count + 1;
    end
  end

  // DRIVER
  // The model sees every clock exactly as the design samples it, rst_n included.
  // The design takes the samples of a model clock one clock later, so the
  // read side takes the last valid clock of a frame FRONT_DEPTH clocks after
  // the model's step for the next frame's read time, and decides that frame
  // DECISION_CLOCKS later.
  localparam longint FRONT_DEPTH = 8;
  localparam longint DECISION_CLOCKS = 4;
  longint resync_clock;  // clock of the model's last resynchronization decision
  longint resyncs_seen;
  longint model_apply_clock;  // clock whose model step takes a timed apply first
  longint frame_end_clock;  // clock whose model step takes the current frame's last valid word
  longint last_frame_end;  // the same for the last frame that has ended, -1 none
  int presetn_after_frame;  // +presetn_after_frame=K, -1 off

  // Resets timed from an event, per reset (0 rst_n, 1 presetn)
  typedef enum int {
    ANCHOR_CLOCK,
    ANCHOR_FRAME,
    ANCHOR_APPLY,
    ANCHOR_RESYNC
  } anchor_e;
  anchor_e reset_anchor   [2];
  longint  reset_offset   [2];  // first low clock minus the event
  longint  reset_reference[2];  // clock of the event, -1 until it is known
  bit      late_applies;
  longint  apply_write_clock;  // clock of the last apply written
  longint  apply_load_clock;  // its load, the boundary's last valid word plus FRONT_DEPTH

  // Reads of the model's read side, for +expect_decoded
  typedef struct {
    int     frame;
    longint epoch;      // resynchronizations before the read
    bit     disturbed;  // a lane was substituted
  } read_record_t;

  bit           expect_decoded;
  bit           expect_no_id_alarm;
  read_record_t read_log           [$];
  int           apply_frames       [$];  // frame read at the boundary of each apply's load
  longint       reads_logged;
  longint       substituted_logged;

  always @(posedge clk) begin
    if (model_open) begin
      bit next_valid;
      bit next_strobe;
      bit [SAMPLES_W-1:0] next_i;
      bit [SAMPLES_W-1:0] next_q;
      bit [FACTORS_W-1:0] next_factor;
      bit next_rst_n;
      next_rst_n = !datapath_hold;
      if (clock_count == model_apply_clock) apply_model_mode();

      // The model's read side decides a frame FRONT_DEPTH clocks before the
      // design's, so the sequence gives notice of presetn that much ahead.
      // Notice and presetn are taken here and not where they are driven, so
      // that the order of processes does not matter. The notice is seen one
      // clock after it is set.
      if (presetn_notice && !model_notice) cfec_dpi_interface_reset(int'(FRONT_DEPTH) - 1);
      model_notice <= presetn_notice;
      if (model_presetn && !presetn) check_presetn_fall();
      model_presetn <= presetn;
      if (idle_left > 0) cfec_dpi_hold(2);
      cfec_dpi_clock(int'(next_rst_n), next_valid, next_strobe, next_i, next_q, next_factor);
      if (idle_left > 0) begin
        cfec_dpi_hold(0);
        idle_left <= idle_left - 1;
      end
      if (idle_clocks > 0) place_idle_clocks(next_valid);

      // Frame ends of the read side, assuming no idle clocks
      if (cfec_dpi_next_boundary() >= 0) begin
        frame_end_clock <= clock_count + cfec_dpi_next_boundary() - cfec_dpi_valid_clock();
        if (next_valid && cfec_dpi_next_boundary() == cfec_dpi_valid_clock())
          last_frame_end <= clock_count;
      end
      if (cfec_dpi_event(0) != resyncs_seen) begin
        resyncs_seen <= cfec_dpi_event(0);
        resync_clock <= clock_count;
        resync_decisions.push_back(cfec_dpi_event(5));
        $display("%t model resynchronization %0d (%s) with decision clock %0d", $time,
                 cfec_dpi_event(0), resync_cause_name(int'(cfec_dpi_event(4))), cfec_dpi_event(5));
        if (reset_anchor[0] != ANCHOR_CLOCK || reset_anchor[1] != ANCHOR_CLOCK) begin
          $display("%t resynchronization decided in the model at clock %0d, in the design at %0d",
                   $time, clock_count, clock_count + FRONT_DEPTH + DECISION_CLOCKS);
        end
      end
      if (expect_decoded) log_read();

      // Beats queued before this mark left before the reset
      if (model_rst_n && !next_rst_n) begin
        beat_t mark;
        mark = '{kind: BEAT_DATA, default: '0};
        mark.kind = BEAT_DATAPATH_RESET;
        mark.reset_boundary = cfec_dpi_restart_frames();
        scoreboard.push(mark);
      end
      model_rst_n <= next_rst_n;
      rst_n       <= next_rst_n;
      in_valid    <= next_valid;
      enh_strobe  <= next_strobe;
      in_i        <= next_i;
      in_q        <= next_q;
      enh_factor  <= next_factor;
    end
    clock_count <= clock_count + 1;
  end

  // SINK
  function automatic bit tready_forced_low(longint clock);
    return tready_low_clock >= 0 && clock >= tready_low_clock &&
        clock < tready_low_clock + tready_low_clocks;
  endfunction

  always @(posedge clk) begin
    if (tready_forced_low(clock_count + 1)) m_axis_tready <= 1'b0;
    else if (backpressure_percent > 0)
      m_axis_tready <= ($urandom_range(99) >= backpressure_percent);
    else m_axis_tready <= 1'b1;
  end

  // MONITOR
  // +trace_frames prints every frame the sink takes, with the transmitted
  // frame its first beat is nearest to
  longint offered_clock;
  logic   offered;
  bit     trace_frames;
  int     trace_beats;
  always @(posedge clk) begin
    if (!presetn) begin
      offered <= 1'b0;
    end else if (m_axis_tvalid) begin
      longint first_offer;
      first_offer = offered ? offered_clock : clock_count;
      if (!offered) offered_clock <= clock_count;
      offered <= !m_axis_tready;
      if (m_axis_tready) begin
        beat_t beat;
        beat         = '{kind: BEAT_DATA, default: '0};
        beat.kind    = BEAT_DATA;
        beat.data    = m_axis_tdata;
        beat.keep    = m_axis_tkeep;
        beat.last    = m_axis_tlast;
        beat.user    = m_axis_tuser;
        beat.offered = first_offer;
        scoreboard.push(beat);
        if (trace_frames) begin
          if (trace_beats == 0) begin
            $display("%t trace: clock %0d frame start nearest to %0d, tuser %b", $time, clock_count,
                     cfec_dpi_identify(m_axis_tdata), m_axis_tuser);
          end
          if (m_axis_tlast) begin
            $display("%t trace: clock %0d tlast after %0d beats, tuser %b", $time, clock_count,
                     trace_beats + 1, m_axis_tuser);
          end
          trace_beats <= m_axis_tlast ? 0 : trace_beats + 1;
        end
        last_beat_clock <= clock_count;
        if (m_axis_tlast) frames_with_tlast <= frames_with_tlast + 1;
      end
    end
    if (model_open) scoreboard.process();
  end

  // ACTIVITY
  // The decoder's per-clock counts are read through the hierarchy, as a
  // monitor only, over the traffic once the stream has settled. A netlist
  // has no such hierarchy, so gate-level runs (CFEC_GATE) leave the probes out.
  longint activity_clocks;
  longint activity_decodes;
  longint activity_flips;
`ifndef CFEC_GATE
  always @(posedge clk) begin
    if (model_open && rst_n && scoreboard.frames_done >= ACTIVITY_START_FRAMES &&
        clock_count < run_clocks) begin
      activity_clocks  <= activity_clocks + 1;
      activity_decodes <= activity_decodes + longint'(u_dut.u_decoder.engine_decodes);
      activity_flips   <= activity_flips + longint'(u_dut.u_decoder.flip_writes);
    end
  end
`endif

  // Watchdog
  always @(posedge clk) begin
    if (model_open && rst_n && presetn &&
        !(tready_low_clock >= 0 && clock_count < tready_low_clock + tready_low_clocks + longint'(IDLE_LIMIT))) begin
      longint since;
      since = clock_count - (last_beat_clock > stream_start_clock ? last_beat_clock
                                                                  : stream_start_clock);
      if (last_beat_clock > stream_start_clock ? since > longint'(IDLE_LIMIT) : since > longint'(START_LIMIT)) begin
        fail($sformatf("no output beat for %0d clocks", since));
        finish_run();
      end
    end
  end

  // ASSERTIONS ON THE PORTS
  property stream_held;
    @(posedge clk) disable iff (!presetn)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    ) && $stable(
        m_axis_tuser
    ) && $stable(
        m_axis_tkeep
    );
  endproperty
  assert property (stream_held)
  else fail("stream beat changed or withdrew before it was accepted");

  assert property (@(posedge clk) !presetn |-> !m_axis_tvalid && !pready)
  else fail("tvalid or pready high while presetn is low");

  assert property (@(posedge clk) disable iff (!presetn)
                   m_axis_tvalid && m_axis_tuser[TUSER_TRUNCATED] |-> m_axis_tlast)
  else fail("truncation flag without tlast");

  assert property (@(posedge clk) disable iff (!presetn) !$isunknown({m_axis_tvalid, pready, irq}))
  else fail("control output unknown");

  // APB DRIVER
  task automatic apb_write(input logic [11:0] address, input logic [31:0] value);
    logic error;
    u_apb.write(address, value, 4'hF, error);
    if (error) fail($sformatf("APB write of %h raised pslverr", address));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    u_apb.read(address, data, error);
    if (error) fail($sformatf("APB read of %h raised pslverr", address));
  endtask

  task automatic read_counter(input logic [11:0] address, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(address, low);
    apb_read(address + 12'h4, high);
    value = longint'({high, low});
  endtask

  // RESETS
  // Each reset ends with an APB access in the first clock after it. The hold
  // flag is written nonblocking, because the driver samples it at the same
  // edge and a blocking write would let rst_n rise a clock early.
  task automatic datapath_reset();
    datapath_hold <= 1'b1;
    repeat (RESET_CLOCKS) @(posedge clk);
    datapath_hold <= 1'b0;
    @(posedge clk);
    check_status_access();
    stream_start_clock = clock_count;
  endtask

  task automatic interface_reset();
    beat_t mark;
    mark = '{kind: BEAT_DATA, default: '0};
    mark.kind = BEAT_INTERFACE_RESET;
    presetn_notice <= 1'b1;
    repeat (int'(FRONT_DEPTH)) @(posedge clk);
    presetn_notice <= 1'b0;
    presetn <= 1'b0;
    @(posedge clk);
    scoreboard.push(mark);
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    presetn <= 1'b1;
    check_id_access();
    program_case();
    stream_start_clock = clock_count;
  endtask

  // Called in the clock after presetn's first low clock, before the model's step
  function automatic void check_presetn_fall();
    longint after;
    if (cfec_dpi_interface_reset_due() == 0)
      fail("presetn fell in a clock the model was not told of");
    if (last_frame_end < 0) return;
    after = clock_count - 1 - last_frame_end;
    $display("%t presetn first low %0d clocks after the last valid word of a frame", $time, after);
    if (presetn_after_frame >= 0 && after != longint'(presetn_after_frame)) begin
      fail($sformatf("presetn fell %0d clocks after a frame's last valid word, not %0d", after,
                     presetn_after_frame));
    end
  endfunction

  // presetn falls at the case's clock, or with +presetn_after_frame=K K clocks
  // after the last valid word of the first frame to end from that clock on
  function automatic bit interface_reset_due(longint reset_clock);
    if (reset_clock < 0 || clock_count < reset_clock - FRONT_DEPTH) return 1'b0;
    if (presetn_after_frame < 0) return 1'b1;
    return cfec_dpi_next_boundary() >= 0 &&
        clock_count == frame_end_clock + longint'(presetn_after_frame) - FRONT_DEPTH;
  endfunction

  task automatic check_id_access();
    logic [31:0] data;
    apb_read(ADDR_ID, data);
    if (data != 32'hCFEC_0100) fail($sformatf("ID reads %h", data));
  endtask

  task automatic check_status_access();
    logic [31:0] data;
    apb_read(ADDR_STATUS, data);
  endtask

  task automatic check_build();
    logic [31:0] data;
    apb_read(ADDR_BUILD, data);
    if (data != {8'(DECODE_DEPTH), 8'(COMMIT_BUDGET), 8'(ENGINES), 8'(N)}) begin
      fail($sformatf("BUILD reads %h", data));
    end
  endtask

  // Case settings that differ from the reset values go in before traffic
  task automatic program_setting(input logic [11:0] address, input string key,
                                 input logic [31:0] reset_value, inout bit changed);
    logic [31:0] value;
    value = 32'(cfec_dpi_case(key));
    if (value != reset_value) begin
      apb_write(address, value);
      changed = 1'b1;
    end
  endtask

  task automatic program_case();
    bit changed = 1'b0;
    program_setting(ADDR_CFG_MODE, "cfg_mode", 32'h0000_01F0, changed);
    program_setting(ADDR_CFG_ALIGN, "cfg_align", 32'h0003_4306, changed);
    program_setting(ADDR_CFG_DESKEW, "cfg_deskew", 32'h0000_0404, changed);
    program_setting(ADDR_CFG_QUANT, "cfg_quant", 32'h0000_0833, changed);
    program_setting(ADDR_CFG_FAULT, "cfg_fault", 32'h0804_0800, changed);
    if (changed) begin
      apb_write(ADDR_CTRL, CTRL_APPLY);
      cfec_dpi_apply(int'(cfec_dpi_case("cfg_mode")), int'(cfec_dpi_case("cfg_align")),
                     int'(cfec_dpi_case("cfg_deskew")), int'(cfec_dpi_case("cfg_quant")),
                     int'(cfec_dpi_case("cfg_fault")));
    end
  endtask

  function automatic void model_apply(longint mode);
    cfec_dpi_apply(int'(mode), int'(cfec_dpi_case("cfg_align")), int'(cfec_dpi_case("cfg_deskew")),
                   int'(cfec_dpi_case("cfg_quant")), int'(cfec_dpi_case("cfg_fault")));
  endfunction

  function automatic void apply_model_mode();
    model_apply(cfec_dpi_case("apply_mode"));
  endfunction

  // MODE CHANGE
  // The apply is written in the middle of the frame before the one named by
  // the case, so that it lands on the same read-side boundary in the design
  // and in the model whatever the pipeline depth in front of the deskew. A
  // case can name a second frame, before which its own CFG_MODE goes back.
  task automatic apply_when_due(inout int done);
    int            frame;
    longint        mode;
    longint        boundary;
    logic   [31:0] status;
    frame = int'(cfec_dpi_case(done == 0 ? "apply_frame" : "return_apply_frame"));
    mode = cfec_dpi_case(done == 0 ? "apply_mode" : "cfg_mode");
    boundary = cfec_dpi_next_boundary();
    if (done > 1 || frame < 0 || boundary < 0) return;
    if (late_applies ? cfec_dpi_next_frame() < frame : cfec_dpi_next_frame() != frame) return;
    if (boundary - cfec_dpi_valid_clock() > longint'(frame_clocks) / 2) return;
    apb_write(ADDR_CFG_MODE, 32'(mode));
    apb_write(ADDR_CTRL, CTRL_APPLY);
    model_apply(mode);
    apply_write_clock = clock_count;
    apply_load_clock  = frame_end_clock + FRONT_DEPTH;
    apply_frames.push_back(frame);
    // An apply written before the first read of a synchronization has loaded
    // by the time of this read
    apb_read(ADDR_STATUS, status);
    if ((status & STATUS_APPLY_PENDING) != 32'(cfec_dpi_apply_pending())) begin
      fail($sformatf("STATUS.APPLY_PENDING is %0d right after CTRL.APPLY, the model has %0d",
                     status & STATUS_APPLY_PENDING, cfec_dpi_apply_pending()));
    end
    $display("%t apply of CFG_MODE %h before frame %0d", $time, mode, frame);
    done++;
  endtask

  // RESYNCHRONIZATION COUNT
  // RESYNCS is compared after every resynchronization of the model, so that a
  // case fails at the first one the design counts differently. The snapshot
  // is placed clear of every decision clock, because the count may step in the
  // decision clock or the one after. Resets and other APB traffic turn it off.
  localparam longint RESYNC_CHECK_AFTER = 8;
  localparam longint RESYNC_CHECK_GUARD = 3;
  longint resync_decisions[$];
  int     resyncs_checked;
  bit     resync_check_on;

  function automatic string resync_cause_name(int cause);
    case (cause)
      2: return "software";
      3: return "late";
      4: return "lost";
      5: return "lag";
      default: return $sformatf("cause %0d", cause);
    endcase
  endfunction

  task automatic check_resyncs_when_due();
    longint taken;
    int expected;
    logic [31:0] low;
    if (!resync_check_on || resyncs_checked >= resync_decisions.size()) return;
    if (clock_count < resync_decisions[resyncs_checked] + RESYNC_CHECK_AFTER) return;
    taken = clock_count + 3;
    expected = 0;
    foreach (resync_decisions[k]) begin
      if (resync_decisions[k] >= taken - RESYNC_CHECK_GUARD && resync_decisions[k] <= taken + 1)
        return;
      if (resync_decisions[k] < taken) expected++;
    end
    apb_write(ADDR_CTRL, CTRL_SNAPSHOT);
    apb_read(ADDR_RESYNCS, low);
    resyncs_checked = expected;
    if (low != 32'(expected)) begin
      fail($sformatf("RESYNCS is %0d in the snapshot of clock %0d, the model has %0d (decision clocks %p)",
                     low, taken, expected, resync_decisions));
      resync_check_on = 1'b0;
    end
  endtask

  // SOFTWARE RESYNCHRONIZATION
  // The request goes out in the middle of the frame before the one named by
  // the case, for the same reason as the apply.
  task automatic resync_when_due(inout bit done);
    int     frame;
    longint boundary;
    frame = int'(cfec_dpi_case("resync_frame"));
    boundary = cfec_dpi_next_boundary();
    if (done || frame < 0 || boundary < 0 || cfec_dpi_next_frame() != frame) return;
    if (boundary - cfec_dpi_valid_clock() > longint'(frame_clocks) / 2) return;
    apb_write(ADDR_CTRL, CTRL_RESYNC);
    cfec_dpi_resync();
    $display("%t CTRL.RESYNC before frame %0d", $time, frame);
    done = 1'b1;
  endtask

  // EVENTS TIMED FROM A RESYNCHRONIZATION
  // +gap_apply=K loads an apply of the case's apply_mode K clocks before the
  // first frame boundary that the read side's timer makes after the first
  // decision, one frame length of the old settings later, while the read side
  // synchronizes. The CTRL write starts 3 clocks before the load, and the
  // model takes the apply in the step whose word enters in the load clock.
  int     gap_apply;
  int     gap_apply_state;  // 0 waiting, 1 shadow written, 2 applied
  int     reset_after_resync;  // +reset_after_resync=K, rst_n low K clocks after the decision
  bit     timed_reset_done;

  task automatic gap_apply_when_due();
    longint load;
    if (gap_apply < 0 || gap_apply_state == 2 || resyncs_seen == 0) return;
    if (gap_apply_state == 0) begin
      apb_write(ADDR_CFG_MODE, 32'(cfec_dpi_case("apply_mode")));
      gap_apply_state = 1;
      return;
    end
    load = resync_clock + FRONT_DEPTH + longint'(frame_clocks) - longint'(gap_apply);
    if (clock_count < load - 3) return;
    if (clock_count > load - 3) begin
      fail("the apply in the synchronization gap could not be placed");
      gap_apply_state = 2;
      return;
    end
    model_apply_clock = clock_count + 2;
    apb_write(ADDR_CTRL, CTRL_APPLY);
    $display("%t apply of CFG_MODE %h loads %0d clocks before the timer boundary", $time,
             cfec_dpi_case("apply_mode"), gap_apply);
    gap_apply_state = 2;
  endtask

  // rst_n is first sampled low at clock j + 2 when the hold is set at clock j
  function automatic bit reset_due();
    if (reset_after_resync == -1000 || timed_reset_done || resyncs_seen == 0) return 1'b0;
    return clock_count >= resync_clock + FRONT_DEPTH + DECISION_CLOCKS - 2 +
        longint'(reset_after_resync);
  endfunction

  // A timed reset is placed once its event is known. A frame end is taken when
  // the offset still lies ahead, and otherwise the next one. rst_n is first
  // low 2 clocks and presetn FRONT_DEPTH clocks after its task starts.
  function automatic bit timed_reset_due(int which, longint from);
    longint lead;
    if (from <= 0) return 1'b0;
    if (reset_anchor[which] == ANCHOR_CLOCK) return which == 0 ? clock_count >= from :
        interface_reset_due(from);
    lead = which == 0 ? 2 : FRONT_DEPTH;
    if (reset_reference[which] < 0) begin
      case (reset_anchor[which])
        ANCHOR_FRAME:
        if (clock_count >= from && cfec_dpi_next_boundary() >= 0 &&
            frame_end_clock + reset_offset[which] - lead >= clock_count)
          reset_reference[which] = frame_end_clock;
        ANCHOR_APPLY: if (apply_write_clock >= from) reset_reference[which] = apply_load_clock;
        ANCHOR_RESYNC:
        if (resyncs_seen > 0 && resync_clock >= from)
          reset_reference[which] = resync_clock + FRONT_DEPTH + DECISION_CLOCKS;
        default: ;
      endcase
    end
    if (reset_reference[which] < 0 ||
        clock_count < reset_reference[which] + reset_offset[which] - lead)
      return 1'b0;
    $display("%t %s first low at clock %0d, %0d clocks after the %s at clock %0d", $time,
             which == 0 ? "rst_n" : "presetn", clock_count + lead,
             clock_count + lead - reset_reference[which], reset_anchor[which].name(),
             reset_reference[which]);
    return 1'b1;
  endfunction

  // EDGES OF THE SYNCHRONIZED STATE
  // A case with an edge places an apply or CTRL.RESYNC at every offset of
  // edge_offsets (or +edge_offset=K alone) from one edge each, in the clock
  // that takes the request. The edge comes from a copy of the model run
  // ahead, and the model is told of the request before its read side gets
  // there. STATUS is read in every transfer from 12 clocks before the edge
  // to 8 after it.
  localparam int EDGE_ENTER_RESET = 0;
  localparam int EDGE_ENTER_RESYNC = 1;
  localparam int EDGE_LEAVE_SOFTWARE = 2;
  localparam int EDGE_FORECAST_FRAMES = 24;
  localparam longint EDGE_NOTICE = 16;
  localparam logic [11:0] ADDR_ACTIVE_QUANT = 12'h03C;

  int     edge_cause;
  int     edge_offset;
  int     edge_offset_last;
  longint edge_settle;  // no new edge before this clock
  bit     edge_quant_changed;
  bit     edge_done;

  // A request is taken in the clock after the access phase of its write
  task automatic write_taken_at(input longint clock, input logic [11:0] address,
                                input logic [31:0] value);
    while (clock_count < clock - 3) @(posedge clk);
    if (clock_count != clock - 3) fail($sformatf("a write for clock %0d could not be placed", clock));
    apb_write(address, value);
  endtask

  // A read returns STATUS as it stands in the setup phase
  task automatic check_status_at_edge();
    logic [31:0] status;
    longint setup;
    setup = clock_count + 1;
    apb_read(ADDR_STATUS, status);
    if (status[1] != 1'(cfec_dpi_synced_at(setup))) begin
      fail($sformatf("STATUS.DESKEW_SYNCED is %0d in clock %0d, the model has %0d", status[1], setup,
                     cfec_dpi_synced_at(setup)));
    end
    if (cfec_dpi_case("edge_resync") == 0 && status[0] != 1'(cfec_dpi_apply_pending_at(setup))) begin
      fail($sformatf("STATUS.APPLY_PENDING is %0d in clock %0d, the model has %0d", status[0], setup,
                     cfec_dpi_apply_pending_at(setup)));
    end
  endtask

  task automatic poll_status_until(input longint clock);
    while (clock_count + 3 <= clock) check_status_at_edge();
  endtask

  // Software resynchronization in the middle of a frame, to make an edge
  task automatic resync_mid_frame();
    longint clock;
    while (cfec_dpi_next_boundary() < 0 ||
           cfec_dpi_next_boundary() - cfec_dpi_valid_clock() > longint'(frame_clocks) / 2)
      @(posedge clk);
    clock = clock_count + EDGE_NOTICE + 4;
    if (cfec_dpi_request_resync(clock) != 0) fail("the model was told of a resync too late");
    write_taken_at(clock, ADDR_CTRL, CTRL_RESYNC);
  endtask

  task automatic place_at_edge(input longint edge_clock);
    longint clock;
    logic [31:0] quant;
    logic [31:0] active;
    clock = edge_clock + longint'(edge_offset);
    quant = 32'(edge_quant_changed ? cfec_dpi_case("cfg_quant") : cfec_dpi_case("edge_apply_quant"));
    if (clock < clock_count + EDGE_NOTICE + 8) begin
      fail($sformatf("the request %0d clocks from the edge in clock %0d could not be placed",
                     edge_offset, edge_clock));
      return;
    end
    if (cfec_dpi_case("edge_resync") != 0) begin
      if (cfec_dpi_request_resync(clock) != 0) fail("the model was told of a resync too late");
    end else begin
      apb_write(ADDR_CFG_QUANT, quant);
      if (cfec_dpi_request_apply(clock, int'(cfec_dpi_case("cfg_mode")),
                                 int'(cfec_dpi_case("cfg_align")), int'(cfec_dpi_case("cfg_deskew")),
                                 int'(quant), int'(cfec_dpi_case("cfg_fault"))) != 0)
        fail("the model was told of an apply too late");
      edge_quant_changed = !edge_quant_changed;
    end
    while (clock_count < edge_clock - 12 && clock_count < clock - 12) @(posedge clk);
    poll_status_until(clock - 3);
    write_taken_at(clock, ADDR_CTRL, cfec_dpi_case("edge_resync") != 0 ? CTRL_RESYNC : CTRL_APPLY);
    $display("%t %s taken in clock %0d, %0d clocks from the edge in clock %0d", $time,
             cfec_dpi_case("edge_resync") != 0 ? "CTRL.RESYNC" : "apply", clock, edge_offset, edge_clock);
    poll_status_until(edge_clock + 8 > clock + 8 ? edge_clock + 8 : clock + 8);

    // Outcome once the read side has settled
    if (cfec_dpi_case("edge_resync") == 0) begin
      repeat (frame_clocks) @(posedge clk);
      apb_read(ADDR_ACTIVE_QUANT, active);
      if (active != 32'(cfec_dpi_active_quant())) begin
        fail($sformatf("ACTIVE_QUANT is %h, the model has %h", active, cfec_dpi_active_quant()));
      end
    end
  endtask

  task automatic edge_when_due();
    longint edge_clock;
    if (edge_cause < 0 || edge_done || clock_count < edge_settle) return;
    if (cfec_dpi_synced_at(clock_count) == 0) return;
    if (edge_cause == EDGE_ENTER_RESET) begin
      datapath_reset();
      timed_reset_done = 1'b1;
    end
    else if (edge_cause == EDGE_ENTER_RESYNC || edge_cause == EDGE_LEAVE_SOFTWARE) resync_mid_frame();
    edge_clock = cfec_dpi_forecast(edge_cause, clock_count, EDGE_FORECAST_FRAMES * frame_clocks);
    if (edge_clock < 0) begin
      fail($sformatf("the model makes no edge of cause %0d within %0d frames", edge_cause,
                     EDGE_FORECAST_FRAMES));
      edge_done = 1'b1;
      return;
    end
    place_at_edge(edge_clock);
    edge_settle = clock_count + 2 * frame_clocks;
    if (edge_offset == edge_offset_last) edge_done = 1'b1;
    edge_offset++;
  endtask

  // STATUS
  task automatic check_status();
    logic [31:0] status;
    int mask;
    int expected;
    apb_read(ADDR_STATUS, status);
    expected = cfec_dpi_status(mask);
    if ((status & mask) != (expected & mask)) begin
      fail($sformatf("STATUS is %h, the model expects %h under mask %h", status, expected, mask));
    end
  endtask

  // Sticky interrupt sources, except OUT_TRUNCATED which the sink decides and
  // SKEW_OVERFLOW when the case clears it as it counts
  int overflow_expected;  // expect_skew_overflows, -1 unchecked

  task automatic check_interrupts();
    logic [31:0] raw;
    logic [31:0] mask;
    int expected;
    apb_read(ADDR_IRQ_RAW, raw);
    expected = cfec_dpi_irq();
    mask = overflow_expected >= 0 ? 32'hF9 : 32'hFB;
    if ((raw & mask) != (32'(expected) & mask)) begin
      fail($sformatf("IRQ_RAW is %h, the model expects %h under mask %h", raw, expected, mask));
    end
  endtask

  // BLOCK FLAGS AT THE SINK
  // With +check_block_flags the blocks are also counted from the port alone,
  // each by the beat that holds its middle payload bit, which it shares with
  // no other block. The snapshot at the end must count exactly the blocks the
  // sink has seen by then, and as flagged those whose beat had tuser[0] set.
  bit     check_block_flags;
  int     sink_beat;  // beat of the open frame at the sink
  longint sink_blocks;
  longint sink_flagged_blocks;
  longint sink_blocks_at_snapshot;
  longint sink_flagged_at_snapshot;

  function automatic bit holds_block_middle(int beat);
    for (int block = 0; block < BLOCKS_PER_FRAME; block++) begin
      if ((block * BLOCK_PAYLOAD + BLOCK_PAYLOAD / 2) / TDATA_W == beat) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!presetn) begin
      sink_beat <= 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      if (holds_block_middle(sink_beat)) begin
        sink_blocks <= sink_blocks + 1;
        if (m_axis_tuser[TUSER_FLAGGED]) sink_flagged_blocks <= sink_flagged_blocks + 1;
      end
      sink_beat <= m_axis_tlast ? 0 : sink_beat + 1;
    end
  end

  // CORE FAULT OF A STOPPED CORE
  // With +core_fault_check IRQ_EN holds CORE_FAULT alone from the start, and
  // irq must stay low while the model has no CORE_FAULT pending. STATUS and
  // IRQ_RAW are read a frame before the case's apply and two frames after its
  // load, away from the clocks where the active CORE_EN changes.
  localparam logic [31:0] IRQ_CORE_FAULT = 32'h10;
  localparam logic [31:0] STATUS_CORE_FAULT = 32'h0F00;

  bit core_fault_check;
  int core_fault_reads;
  bit irq_watched;
  bit irq_failed;

  always @(posedge clk) begin
    if (irq_watched && presetn && irq === 1'b1 && (cfec_dpi_irq() & IRQ_CORE_FAULT) == 0 &&
        !irq_failed) begin
      fail("irq high with CORE_FAULT enabled alone, and the model has raised none");
      irq_failed <= 1'b1;
    end
  end

  // The bound APB traffic checks the pin against the IRQ_EN it wrote itself,
  // so it is told of this write
  task automatic enable_core_fault_irq();
    apb_write(ADDR_IRQ_EN, IRQ_CORE_FAULT);
    u_apb_traffic.irq_enable = IRQ_CORE_FAULT[7:0];
    u_apb_traffic.enable_clock = u_apb_traffic.clock;
    irq_watched = 1'b1;
  endtask

  task automatic core_fault_when_due();
    logic  [31:0] status;
    logic  [31:0] raw;
    int           mask;
    int           expected;
    int           model_raw;
    string        when;
    if (!core_fault_check || core_fault_reads > 1) return;
    if (core_fault_reads == 0 && cfec_dpi_next_frame() != int'(cfec_dpi_case("apply_frame")) - 1)
      return;
    if (core_fault_reads == 1 &&
        (apply_load_clock < 0 || clock_count < apply_load_clock + 2 * longint'(frame_clocks)))
      return;
    when = core_fault_reads == 0 ? "before the apply" : "after the apply";
    apb_read(ADDR_STATUS, status);
    expected = cfec_dpi_status(mask);
    apb_read(ADDR_IRQ_RAW, raw);
    model_raw = cfec_dpi_irq();
    $display("%t STATUS %h and IRQ_RAW %h %s", $time, status, raw, when);
    if ((status & STATUS_CORE_FAULT) != (32'(expected) & STATUS_CORE_FAULT)) begin
      fail($sformatf(
           "STATUS.CORE_FAULT is %h %s, the model has %h", status[11:8], when, expected[11:8]));
    end
    if ((raw & IRQ_CORE_FAULT) != (32'(model_raw) & IRQ_CORE_FAULT)) begin
      fail($sformatf("IRQ_RAW is %h %s, the model has %h", raw, when, model_raw));
    end
    if (core_fault_reads == 1 && expected[11:8] == 0)
      fail("the model has no enabled core faulted after the apply");
    if ((model_raw & IRQ_CORE_FAULT) != 0) fail("the model raised CORE_FAULT");
    core_fault_reads++;
  endtask

  // COUNTERS
  // Counters are read with the input held, so that no block is draining, and
  // compared once the model has run far enough to have drained as many.
  longint counter_value      [string];
  longint frames_at_snapshot;
  bit     counters_read;
  // The drain input that finishes the model's frames can add read-side events
  // that the design never sees, so these are taken with the counters
  longint model_resyncs;
  longint model_overflows;

  task automatic read_counters();
    longint value;
    apb_write(ADDR_CTRL, CTRL_SNAPSHOT);
    frames_at_snapshot = frames_with_tlast;
    sink_blocks_at_snapshot = sink_blocks;
    sink_flagged_at_snapshot = sink_flagged_blocks;
    read_counter(ADDR_BLOCKS_DECODED, value);
    counter_value["BLOCKS_DECODED"] = value;
    read_counter(ADDR_BLOCKS_UNCORRECTABLE, value);
    counter_value["BLOCKS_UNCORRECTABLE"] = value;
    for (int l = 0; l < CORES; l++) begin
      read_counter(ADDR_CORR_ONES + 12'(8 * l), value);
      counter_value[$sformatf("CORR_ONES[%0d]", l)] = value;
      read_counter(ADDR_CORR_ZEROS + 12'(8 * l), value);
      counter_value[$sformatf("CORR_ZEROS[%0d]", l)] = value;
    end
    read_counter(ADDR_FRAMES_OUT, value);
    counter_value["FRAMES_OUT"] = value;
    read_counter(ADDR_RESYNCS, value);
    counter_value["RESYNCS"] = value;
    read_counter(ADDR_SKEW_OVERFLOWS, value);
    counter_value["SKEW_OVERFLOWS"] = value;
    read_counter(ADDR_OUT_TRUNCATIONS, value);
    counter_value["OUT_TRUNCATIONS"] = value;
    read_counter(ADDR_OUT_DROPPED_BEATS, value);
    counter_value["OUT_DROPPED_BEATS"] = value;
    counters_read = 1'b1;
    model_resyncs = cfec_dpi_event(0);
    model_overflows = cfec_dpi_event(1);
  endtask

  function automatic void compare_counter(string name, longint expected);
    if (counter_value[name] != expected) begin
      fail($sformatf("%s is %0d, expected %0d", name, counter_value[name], expected));
    end
  endfunction

  function automatic void compare_counters();
    longint blocks;
    blocks = counter_value["BLOCKS_DECODED"];
    if (cfec_dpi_counter(blocks, 0) < 0) begin
      fail($sformatf(
           "BLOCKS_DECODED is %0d, the model drained only %0d", blocks, cfec_dpi_blocks_drained()));
      return;
    end
    compare_counter("BLOCKS_UNCORRECTABLE", cfec_dpi_counter(blocks, 8));
    for (int l = 0; l < CORES; l++) begin
      compare_counter($sformatf("CORR_ONES[%0d]", l), cfec_dpi_counter(blocks, l));
      compare_counter($sformatf("CORR_ZEROS[%0d]", l), cfec_dpi_counter(blocks, 4 + l));
    end
    compare_counter("FRAMES_OUT", frames_at_snapshot);

    // Read side
    compare_counter("RESYNCS", model_resyncs);
    compare_counter("SKEW_OVERFLOWS", model_overflows);

    // Output stage, as the sink saw it
    compare_counter("OUT_TRUNCATIONS",
                    longint'(scoreboard.truncations) + longint'(scoreboard.skipped_frames));
    compare_counter("OUT_DROPPED_BEATS", scoreboard.dropped_beats);
    $display("counters: %0d blocks decoded, %0d frames out, %0d resyncs", blocks,
             counter_value["FRAMES_OUT"], counter_value["RESYNCS"]);
  endfunction

  // SKEW OVERFLOWS
  // With expect_skew_overflows IRQ_RAW is polled, and every SKEW_OVERFLOW seen
  // is counted and cleared. Decisions are a frame apart, so a poll every 16
  // clocks sees each raise of the source.
  localparam longint OVERFLOW_POLL_CLOCKS = 16;
  int     overflow_interrupts;
  longint overflow_polled;

  task automatic count_overflow_interrupts();
    logic [31:0] raw;
    if (overflow_expected < 0 || clock_count < overflow_polled + OVERFLOW_POLL_CLOCKS) return;
    overflow_polled = clock_count;
    apb_read(ADDR_IRQ_RAW, raw);
    if (!raw[1]) return;
    apb_write(ADDR_IRQ_STATUS, 32'h2);
    overflow_interrupts++;
  endtask

  function automatic void check_overflows();
    longint model;
    if (overflow_expected < 0) return;
    model = counters_read ? model_overflows : cfec_dpi_event(1);
    $display("skew overflows: %0d interrupts, model %0d, the case expects %0d", overflow_interrupts,
             model, overflow_expected);
    if (!counters_read) fail("SKEW_OVERFLOWS was never read");
    else compare_counter("SKEW_OVERFLOWS", longint'(overflow_expected));
    if (overflow_interrupts != overflow_expected) begin
      fail($sformatf("%0d SKEW_OVERFLOW interrupts, expected %0d", overflow_interrupts,
                     overflow_expected));
    end
    if (model != longint'(overflow_expected)) begin
      fail($sformatf("the model makes %0d skew overflows, the case expects %0d", model,
                     overflow_expected));
    end
  endfunction

  // FIRST FRAME AFTER THE GAP
  // With expect_after_gap the first frame that the sink takes from frame
  // resync_frame on, found from its first beat and the transmitted payload,
  // must be that frame, and the frame before it resync_frame - 1. The model
  // must carry the discontinuity mark on the same frame, and the design's
  // start mark flags the first block of it.
  int gap_expected;
  int gap_resync_frame;
  int gap_before;
  int gap_first;
  bit gap_first_flagged;
  bit sink_in_frame;

  always @(posedge clk) begin
    if (model_open && presetn && gap_expected >= 0 && m_axis_tvalid && m_axis_tready) begin
      if (!sink_in_frame && gap_first < 0) begin
        int frame;
        frame = cfec_dpi_identify(m_axis_tdata);
        if (frame >= gap_resync_frame) begin
          gap_first <= frame;
          gap_first_flagged <= m_axis_tuser[TUSER_FLAGGED];
        end else begin
          gap_before <= frame;
        end
      end
      sink_in_frame <= !m_axis_tlast;
    end
  end

  function automatic void check_gap();
    if (gap_expected < 0) return;
    $display("gap: frame %0d before, frame %0d after, model discontinuity at frame %0d", gap_before,
             gap_first, cfec_dpi_last_discontinuity());
    if (gap_first != gap_expected || gap_before != gap_resync_frame - 1) begin
      fail($sformatf("the sink took frames %0d and %0d around the gap, expected %0d and %0d",
                     gap_before, gap_first, gap_resync_frame - 1, gap_expected));
    end
    if (cfec_dpi_last_discontinuity() != gap_expected) begin
      fail($sformatf("the model marks frame %0d as the first after the gap, expected %0d",
                     cfec_dpi_last_discontinuity(), gap_expected));
    end
    if (gap_first >= 0 && !gap_first_flagged) begin
      fail($sformatf("frame %0d after the gap has no start mark, its first beat is not flagged",
                     gap_first));
    end
  endfunction

  function automatic void check_sink_blocks();
    if (!counters_read) begin
      fail("the block counts at the sink were never compared with a snapshot");
      return;
    end
    $display("sink: %0d blocks, %0d flagged, at the snapshot", sink_blocks_at_snapshot,
             sink_flagged_at_snapshot);
    if (counter_value["BLOCKS_DECODED"] != sink_blocks_at_snapshot) begin
      fail($sformatf("BLOCKS_DECODED is %0d, the sink saw %0d blocks",
                     counter_value["BLOCKS_DECODED"], sink_blocks_at_snapshot));
    end
    if (counter_value["BLOCKS_UNCORRECTABLE"] != sink_flagged_at_snapshot) begin
      fail($sformatf("BLOCKS_UNCORRECTABLE is %0d, the sink saw %0d flagged blocks",
                     counter_value["BLOCKS_UNCORRECTABLE"], sink_flagged_at_snapshot));
    end
  endfunction

  // DECODED FRAMES
  // With +expect_decoded a frame must leave unflagged when it and the frames
  // read on either side of it in the same synchronization are undisturbed,
  // that is, read with no lane substituted and not at the boundary where an
  // apply loads. The stretch before, between and after the applies must each
  // show DECODED_MIN such frames at the sink.
  localparam int DECODED_MIN = 4;

  function automatic void log_read();
    longint reads;
    longint substituted;
    reads = cfec_dpi_event(3);
    substituted = cfec_dpi_event(2);
    if (reads > reads_logged) begin
      read_record_t record;
      record.frame = (cfec_dpi_next_frame() - 1) & 'hFFFF;
      record.epoch = cfec_dpi_event(0);
      record.disturbed = substituted != substituted_logged;
      read_log.push_back(record);
    end
    reads_logged = reads;
    substituted_logged = substituted;
  endfunction

  function automatic bit read_disturbed(int index);
    foreach (apply_frames[k]) if (apply_frames[k] == read_log[index].frame) return 1'b1;
    return read_log[index].disturbed;
  endfunction

  function automatic void check_decoded();
    int decoded[$];
    int stretch;
    decoded.push_back(0);
    stretch = 0;
    for (int i = 0; i < read_log.size(); i++) begin
      int frame;
      frame = read_log[i].frame;
      foreach (apply_frames[k]) begin
        if (apply_frames[k] == frame) begin
          decoded.push_back(0);
          stretch++;
        end
      end
      if (i == 0 || i + 1 >= read_log.size()) continue;
      if (read_log[i-1].epoch != read_log[i].epoch || read_log[i+1].epoch != read_log[i].epoch)
        continue;
      if (read_disturbed(i - 1) || read_disturbed(i) || read_disturbed(i + 1)) continue;
      if (!scoreboard.finished_frame.exists(frame)) continue;
      if (scoreboard.flagged_frame.exists(frame)) begin
        fail($sformatf("frame %0d left flagged between undisturbed frames", frame));
      end else begin
        decoded[stretch]++;
      end
    end
    foreach (decoded[k]) begin
      $display("decoded: %0d frames %s", decoded[k],
               k == 0 ? "before the first apply" : $sformatf("after the apply at frame %0d",
                                                            apply_frames[k-1]));
      if (decoded[k] < DECODED_MIN) begin
        fail($sformatf("only %0d frames decoded in stretch %0d, at least %0d are needed", decoded[k],
                       k, DECODED_MIN));
      end
    end
  endfunction

  // MISSED ALIGNMENT WORDS
  // With +expect_missed=K every frame after the first K at the sink must
  // follow the one before it and leave unflagged, with these exceptions for
  // the alignment words that the case spoils in more than AW_TOL bits. A
  // frame whose word missed on every enabled lane is erased, so it leaves
  // with every block flagged, and so does the frame before it, whose payload
  // must still be right. The first block of the frame after it pairs with
  // erased bits, so that frame may hold a run of flagged blocks from block 0.
  // A frame whose word missed on some enabled lanes and matched on others is
  // read as written and gets no exception. The lanes stay locked, so LOCK_LOST
  // must never be pending and STATUS must show every enabled lane locked at
  // the end.
  localparam int MISSED_DECODED_MIN = 4;  // unflagged frames needed after the last miss

  int missed_after;

  function automatic int enabled_cores();
    return $countones(cfec_dpi_case("cfg_mode") & 'hF0) == 3 ? 3 : 4;
  endfunction

  // Enabled logical lanes whose word of a transmitter frame misses
  function automatic int lanes_missed(int frame);
    int count;
    count = 0;
    for (int core = 0; core < enabled_cores(); core++) begin
      if (cfec_dpi_spoiled_bits(frame, core) > int'(cfec_dpi_case("cfg_align") & 'h3F)) count++;
    end
    return count;
  endfunction

  function automatic bit frame_missed(int frame);
    return lanes_missed(frame) == enabled_cores();
  endfunction

  function automatic bit frame_spoiled(int frame);
    for (int core = 0; core < CORES; core++) begin
      if (cfec_dpi_spoiled_bits(frame, core) > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Block 0 first, for printing
  function automatic logic [BLOCKS_PER_FRAME-1:0] in_block_order(logic [BLOCKS_PER_FRAME-1:0] flags);
    logic [BLOCKS_PER_FRAME-1:0] reversed;
    for (int block = 0; block < BLOCKS_PER_FRAME; block++) reversed[BLOCKS_PER_FRAME-1-block] = flags[block];
    return reversed;
  endfunction

  function automatic void print_missed(int frame, logic [BLOCKS_PER_FRAME-1:0] flags);
    string bits;
    bits = "";
    for (int core = 0; core < CORES; core++) begin
      bits = {bits, $sformatf(" %0d", cfec_dpi_spoiled_bits(frame, core))};
    end
    $display("missed: frame %0d, wrong bits of the word on lanes 0 to 3%s, %0d of %0d lanes missed, %s %b",
             frame, bits, lanes_missed(frame), enabled_cores(), "flags of blocks 0 to 5",
             in_block_order(flags));
  endfunction

  task automatic check_missed_words();
    logic [31:0] status;
    logic [31:0] raw;
    logic [ 3:0] enabled;
    int          seen;
    int          first;
    int          previous;
    int          missed;
    int          partly_missed;
    int          decoded_after;

    // Lock at the end of the run
    enabled = 4'(cfec_dpi_case("cfg_mode") >> 4);
    apb_read(ADDR_STATUS, status);
    apb_read(ADDR_IRQ_RAW, raw);
    if ((status[7:4] & enabled) != enabled) begin
      fail($sformatf("STATUS.LANE_LOCKED is %b with CORE_EN %b", status[7:4], enabled));
    end
    if (raw[3]) fail("LOCK_LOST is pending");

    // Block flags of every frame at the sink
    seen = 0;
    first = -1;
    previous = -1;
    missed = 0;
    partly_missed = 0;
    decoded_after = 0;
    foreach (scoreboard.finished_frame[frame]) begin
      logic [BLOCKS_PER_FRAME-1:0] flags;
      logic [BLOCKS_PER_FRAME-1:0] wrong;
      logic [BLOCKS_PER_FRAME-1:0] allowed;
      seen++;
      if (seen <= missed_after) continue;
      if (first < 0) first = frame;
      if (previous >= 0 && frame != previous + 1) begin
        fail($sformatf("frame %0d follows frame %0d at the sink", frame, previous));
      end
      previous = frame;
      flags = scoreboard.flagged_blocks.exists(frame) ? scoreboard.flagged_blocks[frame] : '0;
      wrong = scoreboard.wrong_blocks.exists(frame) ? scoreboard.wrong_blocks[frame] : '0;
      if (frame_spoiled(frame - 1) || frame_spoiled(frame) || frame_spoiled(frame + 1)) begin
        print_missed(frame, flags);
      end

      // Erased frame and the frame before it
      if (frame_missed(frame)) begin
        if (flags != '1) begin
          fail($sformatf("frame %0d missed its word on every lane and left the flags %b", frame,
                         in_block_order(flags)));
        end
        missed++;
        decoded_after = 0;
        continue;
      end
      if (frame_missed(frame + 1)) begin
        if (flags != '1) begin
          fail($sformatf("frame %0d before a missed frame left the flags of blocks 0 to 5 %b", frame,
                         in_block_order(flags)));
        end
        if (wrong != '0) begin
          fail($sformatf("frame %0d before a missed frame left blocks 0 to 5 with wrong payload %b",
                         frame, in_block_order(wrong)));
        end
        continue;
      end

      // Every other frame, a partly missed one included
      allowed = '0;
      if (frame_missed(frame - 1)) begin
        for (int block = 0; block < BLOCKS_PER_FRAME && flags[block]; block++) allowed[block] = 1'b1;
      end
      if (lanes_missed(frame) > 0) begin
        partly_missed++;
        decoded_after = 0;
      end
      if ((flags & ~allowed) != '0) begin
        fail($sformatf("frame %0d left the flags of blocks 0 to 5 %b", frame, in_block_order(flags)));
      end else if ((missed > 0 || partly_missed > 0) && flags == '0 && lanes_missed(frame) == 0) begin
        decoded_after++;
      end
    end

    // Every missed word sent in the run is in the frames checked
    for (int frame = 0; frame <= int'(run_clocks) / frame_clocks; frame++) begin
      if (lanes_missed(frame) > 0 && (frame < first || frame > previous)) begin
        fail($sformatf("frame %0d with a missed word was not among the frames checked", frame));
      end
    end
    $display("missed: %0d frames missed their word on every lane and %0d on some", missed,
             partly_missed);
    $display("missed: %0d frames decoded after the last", decoded_after);
    if (missed + partly_missed == 0) fail("no frame with a missed word came out");
    if (decoded_after < MISSED_DECODED_MIN) begin
      fail($sformatf("only %0d frames decoded after the last missed word, at least %0d are needed",
                     decoded_after, MISSED_DECODED_MIN));
    end
  endtask

  // The sticky source shows an alarm at any boundary, the unsynchronized ones
  // included, which the model does not check
  task automatic check_no_id_alarm();
    logic [31:0] raw;
    apb_read(ADDR_IRQ_RAW, raw);
    if (raw[5]) fail("ID_ALARM was raised");
    if ((cfec_dpi_irq() & 32'h20) != 0) fail("the model raised ID_ALARM");
  endtask

  // REVIEW EVENTS
  // Each option fails the run unless its event is seen. A stale drop is
  // credited to a frame with flips from its read to the read three frames
  // later, so such frames must be at least three apart.
  typedef enum {
    HELD_WAITING,
    HELD_BEAT,
    HELD_FRAME_WHOLE,
    HELD_FRAME_CLOSED
  } held_state_e;

  int          unflagged_after;
  longint      late_flagged_beats;
  bit          expect_held_beat;
  bit          expect_reset_closure;
  bit          expect_stale_drops;
  held_state_e held_state;
  bit          held_rst_n;  // rst_n at the clock before
  longint      review_reads;
  longint      stale_at_read[int];  // model stale drops when each frame was read

  initial begin
    if (!$value$plusargs("expect_unflagged_after=%d", unflagged_after)) unflagged_after = -1;
    expect_held_beat     = $test$plusargs("expect_held_beat");
    expect_reset_closure = $test$plusargs("expect_reset_closure");
    expect_stale_drops   = $test$plusargs("expect_stale_drops");
    late_flagged_beats   = 0;
    held_state           = HELD_WAITING;
    held_rst_n           = 1'b0;
    review_reads         = 0;
  end

  // Flagged beats past the start frames
  always @(posedge clk) begin
    if (model_open && presetn && unflagged_after >= 0 && m_axis_tvalid && m_axis_tready &&
        m_axis_tuser[TUSER_FLAGGED] && frames_with_tlast >= longint'(unflagged_after)) begin
      if (late_flagged_beats == 0) begin
        $display("%t flagged beat in frame %0d at the sink", $time, frames_with_tlast + 1);
      end
      late_flagged_beats <= late_flagged_beats + 1;
    end
  end

  // Beat held across rst_n
  always @(posedge clk) begin
    held_rst_n <= rst_n;
    if (!presetn) begin
      if (held_state == HELD_BEAT) held_state <= HELD_WAITING;
    end else if (held_state == HELD_WAITING && held_rst_n && !rst_n && offered &&
                 m_axis_tvalid && !m_axis_tready) begin
      held_state <= HELD_BEAT;
    end else if (held_state == HELD_BEAT && m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
      held_state <= m_axis_tuser[TUSER_TRUNCATED] ? HELD_FRAME_CLOSED : HELD_FRAME_WHOLE;
    end
  end

  // Model stale drops at each frame read
  function automatic void log_stale_drops();
    if (cfec_dpi_event(3) == review_reads) return;
    review_reads = cfec_dpi_event(3);
    stale_at_read[(cfec_dpi_next_frame() - 1) & 'hFFFF] = cfec_dpi_decoder_event(0);
  endfunction

  always @(posedge clk) begin
    if (model_open && expect_stale_drops) log_stale_drops();
  end

  function automatic void check_stale_drops();
    int frames[$];
    for (int k = 0; cfec_dpi_flip_frame(k) >= 0; k++) begin
      int frame;
      frame = cfec_dpi_flip_frame(k);
      if (frames.size() == 0 || frames[$] != frame) frames.push_back(frame);
    end
    if (frames.size() == 0) fail("the case flips no bit");
    foreach (frames[i]) begin
      int frame;
      longint drops;
      frame = frames[i];
      if (i > 0 && frame < frames[i-1] + 3) begin
        fail($sformatf("frames %0d and %0d with flips are too close to tell apart", frames[i-1],
                       frame));
      end
      if (!stale_at_read.exists(frame)) begin
        fail($sformatf("the model never read frame %0d with flips", frame));
        continue;
      end
      drops = stale_at_read.exists(frame + 3) ? stale_at_read[frame+3] : cfec_dpi_decoder_event(0);
      drops -= stale_at_read[frame];
      $display("review: frame %0d with flips, %0d stale drops in the model", frame, drops);
      if (drops == 0) fail($sformatf("the model dropped no stale decode for frame %0d", frame));
      for (int f = frame - 1; f <= frame + 1; f++) begin
        if (!scoreboard.finished_frame.exists(f)) begin
          fail($sformatf("frame %0d never came out whole", f));
        end else if (scoreboard.flagged_frame.exists(f)) begin
          fail($sformatf("frame %0d left flagged", f));
        end
      end
    end
  endfunction

  function automatic void check_review_events();
    if (unflagged_after >= 0) begin
      if (frames_with_tlast <= longint'(unflagged_after)) begin
        fail($sformatf("only %0d frames came out, the check starts after %0d", frames_with_tlast,
                       unflagged_after));
      end
      if (late_flagged_beats > 0) begin
        fail($sformatf("%0d beats flagged after the first %0d frames", late_flagged_beats,
                       unflagged_after));
      end
    end
    if (expect_held_beat) begin
      $display("review: held beat state %s", held_state.name());
      if (held_state != HELD_FRAME_WHOLE) begin
        fail("no beat held across rst_n whose frame ended with its own last beat");
      end
    end
    if (expect_reset_closure && scoreboard.reset_closures == 0) begin
      fail("no frame was closed by rst_n");
    end
    if (expect_stale_drops) check_stale_drops();
  endfunction

  // FROZEN-CORE LIMIT
  // With +limit_frame=F and +limit_blocks=M an unflagged beat of transmitter
  // frame F may differ from the payload in the bits of the blocks in M, which
  // are filled only from samples after every core froze. The run fails unless
  // one of them is seen unflagged and wrong, so that the limit is shown.
  function automatic string block_list(logic [BLOCKS_PER_FRAME-1:0] mask);
    string text;
    text = "";
    for (int block = 0; block < BLOCKS_PER_FRAME; block++) begin
      if (mask[block]) text = {text, $sformatf(" %0d", block)};
    end
    return text.len() == 0 ? " none" : text;
  endfunction

  function automatic void set_limit();
    string text;
    int frame;
    if (!$value$plusargs("limit_frame=%d", frame)) return;
    if (!$value$plusargs("limit_blocks=%s", text)) begin
      fail("+limit_frame without +limit_blocks");
      return;
    end
    scoreboard.limit_frame = frame;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
      scoreboard.limit_blocks = BLOCKS_PER_FRAME'(text.substr(2, text.len() - 1).atohex());
    end else begin
      scoreboard.limit_blocks = BLOCKS_PER_FRAME'(text.atoi());
    end
    if (scoreboard.limit_blocks == '0) fail($sformatf("+limit_blocks=%s names no block", text));
    $display("limit: frame %0d, blocks%s may leave unflagged and wrong", frame,
             block_list(scoreboard.limit_blocks));
  endfunction

  function automatic void check_limit();
    if (scoreboard.limit_frame < 0) return;
    if (!scoreboard.finished_frame.exists(scoreboard.limit_frame)) begin
      fail($sformatf("frame %0d of the limit never came out whole", scoreboard.limit_frame));
    end
    $display("limit: blocks%s of frame %0d left unflagged and wrong",
             block_list(scoreboard.limit_wrong), scoreboard.limit_frame);
    if (scoreboard.limit_wrong == '0) begin
      fail($sformatf("none of blocks%s of frame %0d left unflagged and wrong",
                     block_list(scoreboard.limit_blocks), scoreboard.limit_frame));
    end
  endfunction

  // FROZEN FRAME
  // With +expect_frame_flagged=F every block of transmitter frame F must
  // leave flagged. A freeze that lasts over the next alignment word makes the
  // frame after it a missed frame, which flags the frame of the freeze whole.
  function automatic void check_frame_flagged();
    int frame;
    logic [BLOCKS_PER_FRAME-1:0] flags;
    if (!$value$plusargs("expect_frame_flagged=%d", frame)) return;
    if (!scoreboard.finished_frame.exists(frame)) begin
      fail($sformatf("frame %0d never came out whole", frame));
      return;
    end
    flags = scoreboard.flagged_blocks.exists(frame) ? scoreboard.flagged_blocks[frame] : '0;
    $display("frozen: frame %0d left the flags of blocks 0 to 5 %b, wrong payload in %b", frame,
             in_block_order(flags), in_block_order(
             scoreboard.wrong_blocks.exists(frame) ? scoreboard.wrong_blocks[frame] : '0));
    if (flags != '1) begin
      fail($sformatf("frame %0d left the flags of blocks 0 to 5 %b", frame, in_block_order(flags)));
    end
  endfunction

  // TARGETS
  task automatic report_targets();
    real engine_share;
    real flip_share;
    real blocks;
    real model_slots;
    latency_t worst;
    int late;

    late = scoreboard.late_blocks(longint'(LATENCY_LIMIT), worst);
    if (scoreboard.latency_blocks > 0) begin
      $display("target1 max latency %0d clocks over %0d blocks, block %0d of frame %0d", worst.latency,
               scoreboard.latency_blocks, worst.block, worst.frame);
    end

    // The limit is the product's, so it is checked at full size only, and
    // without a stall of the input or the sink
    if (N == 128 && cfec_dpi_case("backpressure_percent") <= 0 && tready_low_clock < 0 &&
        idle_clocks == 0) begin
      if (scoreboard.latency_blocks == 0) fail("no block latency was measured");
      else if (late > 0) begin
        fail($sformatf("%0d blocks left later than %0d clocks, the latest after %0d", late,
                       LATENCY_LIMIT, worst.latency));
      end
    end

    if (activity_clocks == 0) return;
    blocks = real'(activity_clocks) * BLOCKS_PER_FRAME / frame_clocks;
    engine_share = 100.0 * real'(activity_decodes) / (real'(activity_clocks) * ENGINES);
    flip_share = 100.0 * real'(activity_flips) / (blocks * N * N);
    $display("target3 engine activity %0.2f%% flip writes %0.3f%% over %0d clocks", engine_share,
             flip_share, activity_clocks);
    model_slots = real'(cfec_dpi_activity(3)) * ISSUE_SLOTS * ENGINES;
    if (model_slots > 0) begin
      $display("model over the whole run: %0.2f%% of engine slots active, %0.3f%% flip writes",
               100.0 * real'(cfec_dpi_activity(1)) / model_slots, 100.0 * real'(cfec_dpi_activity(2
               )) / (real'(cfec_dpi_activity(3)) * N * N));
    end
    if (cfec_dpi_case("target3") == 1) begin
      if (engine_share > 25.0)
        fail($sformatf("engine activity %0.2f%% is over 25%%", engine_share));
      if (flip_share > 5.0) fail($sformatf("flip writes %0.3f%% are over 5%%", flip_share));
    end
  endtask

  // END OF RUN
  task automatic finish_run();
    check_gap();

    // Later input finishes the model's last frames
    cfec_dpi_run_on(DRAIN_CLOCKS);
    scoreboard.draining = 1'b1;
    scoreboard.process();
    if (counters_read) compare_counters();
    check_overflows();
    if (check_block_flags) check_sink_blocks();
    if (scoreboard.queue.size() > 0) begin
      fail($sformatf("%0d beats were never compared", scoreboard.queue.size()));
    end
    errors += scoreboard.errors;
    if (expect_decoded) check_decoded();
    check_review_events();
    check_limit();
    check_frame_flagged();
    if (scoreboard.frames_done == 0) fail("no frame came out");
    if (cfec_dpi_case("expect_flagged") == 1 && scoreboard.flagged_beats == 0) begin
      fail("the case expects flagged beats and none came out");
    end
    if (cfec_dpi_event(0) < cfec_dpi_case("expect_resyncs")) begin
      fail($sformatf(
           "the case expects %0d resynchronizations, the model made %0d",
           cfec_dpi_case(
               "expect_resyncs"
           ),
           cfec_dpi_event(
               0
           )
           ));
    end
    if (cfec_dpi_case("expect_resyncs_max") >= 0 &&
        cfec_dpi_event(0) > cfec_dpi_case("expect_resyncs_max")) begin
      fail($sformatf("the case allows at most %0d resynchronizations, the model made %0d",
                     cfec_dpi_case("expect_resyncs_max"), cfec_dpi_event(0)));
    end
    $display("frames %0d, beats %0d (%0d flagged), truncations %0d, reset closures %0d",
             scoreboard.frames_done, scoreboard.checked_beats, scoreboard.flagged_beats,
             scoreboard.truncations, scoreboard.reset_closures);
    $display("skipped frames %0d, beats left unchecked after rst_n %0d", scoreboard.skipped_frames,
             scoreboard.unchecked_after_reset);
    $display("model: %0d resyncs, %0d skew overflows, %0d substituted lanes in %0d frames read",
             cfec_dpi_event(0), cfec_dpi_event(1), cfec_dpi_event(2), cfec_dpi_event(3));
    $display("latency: %0d blocks, maximum %0d clocks from last input symbol to last payload bit",
             scoreboard.latency_blocks, scoreboard.max_latency);
    report_targets();
    cfec_dpi_close();
    model_open = 1'b0;
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  endtask

  // SEQUENCE
  initial begin
    string case_path;
    longint datapath_reset_clock;
    longint interface_reset_clock;
    int applied;
    bit resynced;

    scoreboard      = new();
    errors          = 0;
    set_limit();
    clock_count     = 0;
    datapath_hold   = 1'b1;
    model_rst_n     = 1'b0;
    model_presetn   = 1'b0;
    presetn_notice  = 1'b0;
    model_notice    = 1'b0;
    frame_end_clock = -1;
    last_frame_end  = -1;
    model_open      = 1'b0;
    rst_n           = 1'b0;
    presetn         = 1'b0;
    u_apb.idle();
    in_valid          = 1'b0;
    in_i              = '0;
    in_q              = '0;
    enh_strobe        = 1'b0;
    enh_factor        = '0;
    m_axis_tready     = 1'b0;
    last_beat_clock   = 0;
    frames_with_tlast = 0;
    activity_clocks   = 0;
    activity_decodes  = 0;
    activity_flips    = 0;
    applied           = 0;
    resynced          = 1'b0;
    resync_clock      = -1;
    resyncs_seen      = 0;
    resyncs_checked   = 0;
    model_apply_clock = -1;
    gap_apply_state   = 0;
    idle_left         = 0;
    idle_state        = IDLE_WAITING;
    idle_port_run     = -1;
    idle_port_count   = 0;
    timed_reset_done  = 1'b0;
    reset_anchor      = '{ANCHOR_CLOCK, ANCHOR_CLOCK};
    apply_write_clock = -1;
    apply_load_clock  = -1;
    if (!$value$plusargs("gap_apply=%d", gap_apply)) gap_apply = -1;
    if (!$value$plusargs("presetn_after_frame=%d", presetn_after_frame)) presetn_after_frame = -1;
    if (!$value$plusargs("reset_after_resync=%d", reset_after_resync)) reset_after_resync = -1000;
    expect_decoded     = $test$plusargs("expect_decoded");
    if (!$value$plusargs("expect_missed=%d", missed_after)) missed_after = -1;
    check_block_flags  = $test$plusargs("check_block_flags");
    sink_beat           = 0;
    sink_blocks         = 0;
    sink_flagged_blocks = 0;
    expect_no_id_alarm = $test$plusargs("expect_no_id_alarm");
    core_fault_check   = $test$plusargs("core_fault_check");
    core_fault_reads   = 0;
    irq_watched        = 1'b0;
    irq_failed         = 1'b0;
    reads_logged       = 0;
    substituted_logged = 0;
    counters_read     = 1'b0;
    tready_low_clock  = -1;
    tready_low_clocks = 0;
    run_clocks        = 0;

    overflow_interrupts = 0;
    overflow_polled     = 0;
    gap_before          = -1;
    gap_first           = -1;
    gap_first_flagged   = 1'b0;
    sink_in_frame       = 1'b0;
    trace_frames      = $test$plusargs("trace_frames");
    trace_beats       = 0;
    if (!$value$plusargs("case=%s", case_path)) begin
      $fatal(1, "FAIL: no +case=");
    end
    if (cfec_dpi_open(case_path, N) != 0) begin
      $fatal(1, "FAIL: cannot open case %s", case_path);
    end
    run_clocks = cfec_dpi_case("clocks");
    overflow_expected  = int'(cfec_dpi_case("expect_skew_overflows"));
    gap_expected       = int'(cfec_dpi_case("expect_after_gap"));
    gap_resync_frame   = int'(cfec_dpi_case("resync_frame"));
    edge_cause         = int'(cfec_dpi_case("edge_cause"));
    edge_offset        = int'(cfec_dpi_case("edge_offset_first"));
    edge_offset_last   = int'(cfec_dpi_case("edge_offset_last"));
    if ($value$plusargs("edge_offset=%d", edge_offset)) edge_offset_last = edge_offset;
    edge_settle        = 0;
    edge_quant_changed = 1'b0;
    edge_done          = 1'b0;
    idle_clocks = int'(cfec_dpi_case("apply_idle_clocks"));
    backpressure_percent = int'(cfec_dpi_case("backpressure_percent"));
    datapath_reset_clock = cfec_dpi_case("datapath_reset_clock");
    interface_reset_clock = cfec_dpi_case("interface_reset_clock");
    tready_low_clock = cfec_dpi_case("tready_low_clock");
    tready_low_clocks = cfec_dpi_case("tready_low_clocks");
    reset_anchor[0] = anchor_e'(cfec_dpi_case("datapath_reset_anchor"));
    reset_anchor[1] = anchor_e'(cfec_dpi_case("interface_reset_anchor"));
    reset_offset[0] = cfec_dpi_case("datapath_reset_offset");
    reset_offset[1] = cfec_dpi_case("interface_reset_offset");
    reset_reference = '{-1, -1};
    resync_check_on = datapath_reset_clock == -1 && interface_reset_clock == -1 &&
        reset_after_resync == -1000 && presetn_after_frame < 0 && edge_cause != EDGE_ENTER_RESET &&
        reset_anchor[0] == ANCHOR_CLOCK && reset_anchor[1] == ANCHOR_CLOCK &&
        !$test$plusargs("apb_from") && !$test$plusargs("both_resets");
    if ($test$plusargs("trace_resyncs")) cfec_dpi_trace_resyncs(1);
    late_applies = cfec_dpi_case("late_applies") == 1;
    frame_clocks = OH_CLOCKS +
        ($countones(cfec_dpi_case("cfg_mode") & 'hF0) == 3 ? DATA_CLOCKS_3 : DATA_CLOCKS_4);
    model_open = 1'b1;
    $display("case %s, N=%0d, %0d clocks", case_path, N, run_clocks);

    // Both resets, then an access in the first clock after each
    repeat (RESET_CLOCKS) @(posedge clk);
    presetn <= 1'b1;
    check_id_access();
    check_build();
    program_case();
    if (core_fault_check) enable_core_fault_irq();
    datapath_hold <= 1'b0;
    @(posedge clk);
    check_status_access();
    stream_start_clock = clock_count;

    // Traffic
    while (clock_count < run_clocks) begin
      if (datapath_reset_clock >= 0 && timed_reset_due(0, datapath_reset_clock)) begin
        datapath_reset_clock = -datapath_reset_clock;
        datapath_reset();
      end else if (reset_due()) begin
        $display("%t rst_n low %0d clocks after the resynchronization decision", $time,
                 clock_count + 2 - (resync_clock + FRONT_DEPTH + DECISION_CLOCKS));
        timed_reset_done = 1'b1;
        datapath_reset();
      end else if (timed_reset_due(1, interface_reset_clock)) begin
        interface_reset_clock = -interface_reset_clock;
        interface_reset();
      end else begin
        apply_when_due(applied);
        resync_when_due(resynced);
        gap_apply_when_due();
        edge_when_due();
        check_resyncs_when_due();
        count_overflow_interrupts();
        core_fault_when_due();
        @(posedge clk);
      end
    end
    if ((cfec_dpi_case("apply_frame") >= 0 && applied < 1) ||
        (cfec_dpi_case("return_apply_frame") >= 0 && applied < 2))
      fail("an apply of the case never went out");
    if (cfec_dpi_case("resync_frame") >= 0 && !resynced) fail("the resync of the case never went out");
    if (gap_apply >= 0 && gap_apply_state != 2) fail("the apply in the synchronization gap never went out");
    if (edge_cause >= 0 && !edge_done) fail("the requests at the edges did not all go out");
    if (core_fault_check && core_fault_reads < 2)
      fail("the reads of CORE_FAULT did not all go out");
    if (idle_clocks > 0 && idle_state != IDLE_PLACED) fail("the idle clocks of the case never went out");
    if (idle_clocks > 0 && idle_state == IDLE_PLACED && idle_port_run != idle_clocks) begin
      fail($sformatf("the ports saw %0d idle clocks before the read time, not %0d", idle_port_run,
                     idle_clocks));
    end
    if (reset_after_resync != -1000 && !timed_reset_done) fail("the timed rst_n never went out");
    if (presetn_after_frame >= 0 && interface_reset_clock >= 0)
      fail("the timed presetn never went out");
    if (reset_anchor[0] != ANCHOR_CLOCK && datapath_reset_clock > 0)
      fail("the rst_n timed from an event never went out");
    if (reset_anchor[1] != ANCHOR_CLOCK && interface_reset_clock > 0)
      fail("the presetn timed from an event never went out");

    // Status and counters, with the input held and the sink running free
    backpressure_percent = 0;
    scoreboard.measure_latency = 1'b0;
    cfec_dpi_hold(1);
    repeat (400) @(posedge clk);
    count_overflow_interrupts();
    check_status();
    // After a lone rst_n the counters compare once the model knows what it cut short
    if (interface_reset_clock == -1 && !timed_reset_done &&
        (datapath_reset_clock == -1 || cfec_dpi_reset_split() != 0)) begin
      check_interrupts();
      read_counters();
    end
    if (expect_no_id_alarm) check_no_id_alarm();
    if (missed_after >= 0) check_missed_words();
    cfec_dpi_hold(0);
    finish_run();
  end

endmodule
