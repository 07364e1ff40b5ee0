module cfec_regs_tb;
  import cfec_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam longint CLOCK_LIMIT = 100_000;

  // REGISTER MAP AS SPECIFIED
  typedef struct {
    logic [11:0] address;
    string       name;
    logic [31:0] reset;
    logic [31:0] writable;  // RW bits
  } register_t;

  localparam int CONFIG_REGISTERS = 5;
  register_t config_map[CONFIG_REGISTERS] = '{
      '{12'h010, "CFG_MODE", 32'h0000_01F0, 32'h0000_01F1},
      '{12'h014, "CFG_ALIGN", 32'h0003_4306, 32'h000F_FF3F},
      '{12'h018, "CFG_DESKEW", 32'h0000_0404, 32'h0000_FFFF},
      '{12'h01C, "CFG_QUANT", 32'h0000_0833, 32'h0000_FF73},
      '{12'h020, "CFG_FAULT", 32'h0804_0800, 32'hFFFF_FFFF}
  };

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_ACTIVE = 12'h030;
  localparam logic [11:0] ADDR_IRQ_RAW = 12'h080;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h084;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h088;
  localparam logic [11:0] ADDR_CORR_ONES = 12'h100;
  localparam logic [11:0] ADDR_CORR_ZEROS = 12'h120;
  localparam logic [11:0] ADDR_BLOCKS_DECODED = 12'h140;
  localparam logic [11:0] ADDR_BLOCKS_UNCORRECTABLE = 12'h148;
  localparam logic [11:0] ADDR_DROPPED = 12'h168;
  localparam logic [11:0] ADDR_NOISE_VAR = 12'h200;
  localparam logic [31:0] CTRL_APPLY = 32'h1;
  localparam logic [31:0] CTRL_RESYNC = 32'h2;
  localparam logic [31:0] CTRL_SNAPSHOT = 32'h4;
  localparam logic [31:0] CTRL_SNAPSHOT_CLEAR = 32'h8;

  logic clk;
  logic presetn;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  cfec_cfg_if cfg ();
  cfec_status_if status ();

  cfec_apb_driver u_apb (.*);

  cfec_regs u_dut (
      .clk    (clk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .cfg    (cfg),
      .status (status),
      .irq    (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  int     errors;
  longint clock_count;

  function automatic void fail(string text);
    errors++;
    if (errors < 40) $display("%t ERROR: %s", $time, text);
  endfunction

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > CLOCK_LIMIT) $fatal(1, "FAIL: watchdog after %0d clocks", clock_count);
  end

  // APB REQUESTER
  task automatic write_register(input logic [11:0] address, input logic [31:0] value,
                                input logic [3:0] strobes = 4'hF);
    logic error;
    u_apb.write(address, value, strobes, error);
    if (error) fail($sformatf("write of %h raised pslverr", address));
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    logic error;
    u_apb.read(address, data, error);
    if (error) fail($sformatf("read of %h raised pslverr", address));
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] expected,
                                 input string what);
    logic [31:0] data;
    read_register(address, data);
    if (data !== expected)
      fail($sformatf("%s: %h reads %h, expected %h", what, address, data, expected));
  endtask

  task automatic read_counter(input logic [11:0] address, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_register(address, low);
    read_register(address + 12'h4, high);
    if (high[31:16] != 0) fail($sformatf("counter %h HI word has bits above 47", address));
    value = longint'({high, low});
  endtask

  // DECODER COUNTER REFERENCE
  // A drained block adds its corrections, itself and its flag in one clock. A
  // snapshot holds the counts from before its clock, and a clear starts the new
  // period with the events of its own clock.
  localparam longint COUNT_MAX = 64'h0000_FFFF_FFFF_FFFF;
  localparam int BLOCK_MAX = N * N / 2;  // corrections of one core in one block
  localparam longint NEAR_LIMIT = COUNT_MAX - 64'(BLOCK_MAX / 2);

  typedef struct {
    int ones[CORES];
    int zeros[CORES];
    bit flagged;
  } block_report_t;

  typedef struct {
    longint ones[CORES];
    longint zeros[CORES];
    longint decoded;
    longint uncorrectable;
  } decoder_counts_t;

  block_report_t   next_block;  // driven with the next "block" event
  decoder_counts_t reference_counts;
  decoder_counts_t reference_snapshot;

  function automatic decoder_counts_t no_counts();
    decoder_counts_t counts;
    counts.ones = '{default: 0};
    counts.zeros = '{default: 0};
    counts.decoded = 0;
    counts.uncorrectable = 0;
    return counts;
  endfunction

  function automatic block_report_t no_block();
    block_report_t report;
    report.ones = '{default: 0};
    report.zeros = '{default: 0};
    report.flagged = 1'b0;
    return report;
  endfunction

  function automatic longint saturated(input longint count, input longint increment);
    return count + increment > COUNT_MAX ? COUNT_MAX : count + increment;
  endfunction

  function automatic void reference_clock(input bit block, input bit snapshot, input bit clear);
    if (snapshot) reference_snapshot = reference_counts;
    if (snapshot && clear) reference_counts = no_counts();
    if (block) begin
      for (int core = 0; core < CORES; core++) begin
        reference_counts.ones[core] =
            saturated(reference_counts.ones[core], longint'(next_block.ones[core]));
        reference_counts.zeros[core] =
            saturated(reference_counts.zeros[core], longint'(next_block.zeros[core]));
      end
      reference_counts.decoded = saturated(reference_counts.decoded, 1);
      reference_counts.uncorrectable =
          saturated(reference_counts.uncorrectable, longint'(next_block.flagged));
    end
  endfunction

  function automatic void random_block(input bit flagged);
    for (int core = 0; core < CORES; core++) begin
      next_block.ones[core]  = $urandom_range(BLOCK_MAX);
      next_block.zeros[core] = $urandom_range(BLOCK_MAX);
    end
    next_block.ones[$urandom_range(CORES-1)] = BLOCK_MAX;
    next_block.flagged = flagged;
  endfunction

  function automatic void compare_count(input string name, input longint value,
                                        input longint expected);
    if (value != expected) fail($sformatf("%s is %0d, expected %0d", name, value, expected));
  endfunction

  task automatic compare_decoder_counters(input string what);
    longint value;
    read_counter(ADDR_BLOCKS_DECODED, value);
    compare_count({what, ": BLOCKS_DECODED"}, value, reference_snapshot.decoded);
    read_counter(ADDR_BLOCKS_UNCORRECTABLE, value);
    compare_count({what, ": BLOCKS_UNCORRECTABLE"}, value, reference_snapshot.uncorrectable);
    for (int core = 0; core < CORES; core++) begin
      read_counter(ADDR_CORR_ONES + 12'(8 * core), value);
      compare_count($sformatf("%s: CORR_ONES[%0d]", what, core), value,
                    reference_snapshot.ones[core]);
      read_counter(ADDR_CORR_ZEROS + 12'(8 * core), value);
      compare_count($sformatf("%s: CORR_ZEROS[%0d]", what, core), value,
                    reference_snapshot.zeros[core]);
    end
  endtask

  // Events are driven by the sequence itself, so that one process owns them
  task automatic set_event(input string event_name, input logic value);
    case (event_name)
      "block": begin
        status.block_decoded <= value;
        status.block_uncorrectable <= value && next_block.flagged;
        for (int core = 0; core < CORES; core++) begin
          status.corrected_ones[core]  <= value ? BLOCK_COUNT_W'(next_block.ones[core]) : '0;
          status.corrected_zeros[core] <= value ? BLOCK_COUNT_W'(next_block.zeros[core]) : '0;
        end
      end
      "frame_boundary": status.frame_boundary <= value;
      "truncation": status.truncation <= value;
      default: ;
    endcase
  endtask

  // A write whose access clock carries a status event
  task automatic write_with_event(input logic [11:0] address, input logic [31:0] value,
                                  input string event_name);
    logic [31:0] data;
    logic error;
    bit cut;
    u_apb.start(1'b1, address, value, 4'hF, 3'b000);
    set_event(event_name, 1'b1);
    u_apb.complete(1'b0, data, error, cut);
    set_event(event_name, 1'b0);
    u_apb.release_bus();
    @(posedge clk);
  endtask

  task automatic pulse(input string event_name);
    set_event(event_name, 1'b1);
    @(posedge clk);
    set_event(event_name, 1'b0);
    @(posedge clk);
  endtask

  task automatic interface_reset();
    presetn <= 1'b0;
    repeat (4) @(posedge clk);
    presetn <= 1'b1;
  endtask

  // CHECKS
  task automatic check_reset_values();
    expect_register(ADDR_ID, 32'hCFEC_0100, "ID");
    expect_register(ADDR_BUILD, {8'(DECODE_DEPTH), 8'(COMMIT_BUDGET), 8'(ENGINES), 8'(N)}, "BUILD");
    expect_register(ADDR_CTRL, 32'h0, "CTRL");
    expect_register(ADDR_STATUS, 32'h0, "STATUS");
    for (int index = 0; index < CONFIG_REGISTERS; index++) begin
      expect_register(config_map[index].address, config_map[index].reset, config_map[index].name);
      expect_register(ADDR_ACTIVE + 12'(4 * index), config_map[index].reset, "ACTIVE");
    end
    expect_register(ADDR_IRQ_RAW, 32'h0, "IRQ_RAW");
    expect_register(ADDR_IRQ_EN, 32'h0, "IRQ_EN");
    expect_register(ADDR_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    for (logic [11:0] address = 12'h100; address < 12'h1C8; address += 12'h8) begin
      if (address == 12'h178) continue;
      expect_register(address, 32'h0, "counter LO");
      expect_register(address + 12'h4, 32'h0, "counter HI");
    end
    if (irq !== 1'b0) fail("irq high after reset");
  endtask

  task automatic check_access_types();
    // Read-only registers ignore writes
    write_register(ADDR_ID, 32'h1234_5678);
    expect_register(ADDR_ID, 32'hCFEC_0100, "ID after a write");
    write_register(ADDR_STATUS, 32'hFFFF_FFFF);
    expect_register(ADDR_STATUS, 32'h0, "STATUS after a write");
    write_register(ADDR_IRQ_RAW, 32'hFF);
    expect_register(ADDR_IRQ_RAW, 32'h0, "IRQ_RAW after a write");
    write_register(ADDR_ACTIVE, 32'h0);
    expect_register(ADDR_ACTIVE, config_map[0].reset, "ACTIVE_MODE after a write");
    write_register(ADDR_BLOCKS_DECODED, 32'hFFFF_FFFF);
    expect_register(ADDR_BLOCKS_DECODED, 32'h0, "counter after a write");

    // RW registers keep only their fields, byte by byte
    for (int index = 0; index < CONFIG_REGISTERS; index++) begin
      logic [31:0] expected;
      logic [31:0] value;
      expected = config_map[index].reset;
      write_register(config_map[index].address, 32'hFFFF_FFFF);
      expected = config_map[index].writable;
      expect_register(config_map[index].address, expected, {config_map[index].name, " ones"});
      for (int lane = 0; lane < 4; lane++) begin
        logic [ 3:0] strobes;
        logic [31:0] lane_mask;
        value = $urandom();
        strobes = 4'(1 << lane) | 4'($urandom_range(15) & 4'h5);
        lane_mask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
        write_register(config_map[index].address, value, strobes);
        expected = (expected & ~(lane_mask & config_map[index].writable))
            | (value & lane_mask & config_map[index].writable);
        expect_register(config_map[index].address, expected, {config_map[index].name, " pstrb"});
      end
      // ACTIVE is untouched until an apply
      expect_register(ADDR_ACTIVE + 12'(4 * index), config_map[index].reset, "ACTIVE before apply");
      write_register(config_map[index].address, config_map[index].reset);
    end

    write_register(ADDR_IRQ_EN, 32'hFFFF_FFFF);
    expect_register(ADDR_IRQ_EN, 32'h0000_00FF, "IRQ_EN ones");
    write_register(ADDR_IRQ_EN, 32'h0000_0000, 4'h0);
    expect_register(ADDR_IRQ_EN, 32'h0000_00FF, "IRQ_EN without strobes");
    write_register(ADDR_IRQ_EN, 32'h0);
  endtask

  task automatic check_unmapped();
    logic [11:0] addresses[$] = '{
        12'h024,
        12'h02C,
        12'h044,
        12'h07C,
        12'h08C,
        12'h0FC,
        12'h178,
        12'h17C,
        12'h1C8,
        12'h1FC,
        12'h220,
        12'h800,
        12'hFFC
    };
    repeat (8) addresses.push_back(12'h400 + 12'($urandom_range(255) * 4));
    foreach (addresses[index]) begin
      logic [31:0] data;
      logic error;
      u_apb.read(addresses[index], data, error);
      if (!error || data != 0) begin
        fail($sformatf("unmapped %h read %h with pslverr %0d", addresses[index], data, error));
      end
    end
  endtask

  task automatic check_noise_var();
    for (int tributary = 0; tributary < TRIBS; tributary++) begin
      status.noise_var[tributary] = 16'(16'h1111 * (tributary + 1) + 16'h0101);
    end
    for (int tributary = 0; tributary < TRIBS; tributary++) begin
      expect_register(ADDR_NOISE_VAR + 12'(4 * tributary),
                      32'(16'(16'h1111 * (tributary + 1) + 16'h0101)), "NOISE_VAR");
    end
  endtask

  task automatic check_apply();
    // Without a synchronized read side the load follows in the next clock
    write_register(12'h018, 32'h0000_2222);
    write_register(ADDR_CTRL, CTRL_APPLY);
    expect_register(ADDR_STATUS, 32'h0, "STATUS after an apply with no synchronized read side");
    expect_register(ADDR_ACTIVE + 12'h8, 32'h0000_2222, "ACTIVE_DESKEW without a boundary");
    write_register(ADDR_IRQ_STATUS, 32'hFF);
    write_register(12'h018, 32'h0000_0404);
    write_register(ADDR_CTRL, CTRL_APPLY);
    write_register(ADDR_IRQ_STATUS, 32'hFF);

    // Shadow written, apply pending until the frame boundary
    status.deskew_synced = 1'b1;
    write_register(12'h018, 32'h0000_1234);
    write_register(ADDR_CTRL, CTRL_APPLY);
    expect_register(ADDR_STATUS, 32'h3, "STATUS with an apply pending");
    expect_register(ADDR_ACTIVE + 12'h8, 32'h0000_0404, "ACTIVE_DESKEW before the boundary");
    write_register(ADDR_CTRL, CTRL_APPLY);  // a second apply changes nothing
    if (cfg.read_margin != 8'h04) fail("active read margin moved before the boundary");
    pulse("frame_boundary");
    expect_register(ADDR_ACTIVE + 12'h8, 32'h0000_1234, "ACTIVE_DESKEW after the boundary");
    expect_register(ADDR_STATUS, 32'h2, "STATUS after the load");
    if (cfg.read_margin != 8'h34 || cfg.lost_frames != 8'h12)
      fail("cfg does not carry the active set");
    expect_register(ADDR_IRQ_RAW, 32'h80, "APPLY_DONE raised");
    pulse("frame_boundary");
    expect_register(ADDR_IRQ_RAW, 32'h80, "no second load");

    // A shadow write in the load clock waits for the next apply
    write_register(12'h018, 32'h0000_5656);
    write_register(ADDR_CTRL, CTRL_APPLY);
    write_with_event(12'h018, 32'h0000_7878, "frame_boundary");
    expect_register(ADDR_ACTIVE + 12'h8, 32'h0000_5656, "load takes the old shadow");
    expect_register(12'h018, 32'h0000_7878, "shadow keeps the write of the load clock");
    expect_register(ADDR_STATUS, 32'h2, "no apply pending after the load");

    // Apply in the load clock of nothing pending waits for the next boundary
    write_with_event(ADDR_CTRL, CTRL_APPLY, "frame_boundary");
    expect_register(ADDR_STATUS, 32'h3, "apply written in a boundary clock is pending");
    pulse("frame_boundary");
    expect_register(ADDR_ACTIVE + 12'h8, 32'h0000_7878, "second load");

    // Three-core mode follows CORE_EN
    write_register(12'h010, 32'h0000_01B1);
    write_register(ADDR_CTRL, CTRL_APPLY);
    pulse("frame_boundary");
    if (!cfg.three_core || cfg.core_enable != 4'hB || cfg.modulation != MOD_16QAM) begin
      fail("three cores and 16QAM not active");
    end
    write_register(12'h010, 32'h0000_0130);
    write_register(ADDR_CTRL, CTRL_APPLY);
    pulse("frame_boundary");
    if (cfg.three_core) fail("two cores taken as three-core mode");
    write_register(12'h018, 32'h0000_0404);
    write_register(12'h010, 32'h0000_01F0);
    write_register(ADDR_CTRL, CTRL_APPLY);
    pulse("frame_boundary");
    status.deskew_synced = 1'b0;

    // RESYNC is a one-clock pulse
    fork
      write_register(ADDR_CTRL, CTRL_RESYNC);
      begin
        int pulses = 0;
        repeat (6) begin
          @(posedge clk);
          if (cfg.resync_request) pulses++;
        end
        if (pulses != 1) fail($sformatf("RESYNC gave %0d pulses", pulses));
      end
    join
    expect_register(ADDR_CTRL, 32'h0, "CTRL after RESYNC");
    write_register(ADDR_IRQ_STATUS, 32'hFF);
  endtask

  task automatic check_interrupts();
    // W1C against a new event in the same clock
    write_register(ADDR_IRQ_EN, 32'h04);
    pulse("truncation");
    expect_register(ADDR_IRQ_STATUS, 32'h04, "OUT_TRUNCATED pending");
    if (!irq) fail("irq low with an enabled source pending");
    write_with_event(ADDR_IRQ_STATUS, 32'h04, "truncation");
    expect_register(ADDR_IRQ_RAW, 32'h04, "bit stays set when its event meets the clear");
    write_register(ADDR_IRQ_STATUS, 32'h04);
    expect_register(ADDR_IRQ_RAW, 32'h00, "bit cleared");
    @(posedge clk);
    if (irq) fail("irq high with nothing pending");

    // A pending source that is not enabled does not raise irq
    write_register(ADDR_IRQ_EN, 32'h01);
    pulse("truncation");
    @(posedge clk);
    if (irq) fail("irq high for a disabled source");
    expect_register(ADDR_IRQ_STATUS, 32'h00, "IRQ_STATUS masks by IRQ_EN");
    write_register(ADDR_IRQ_STATUS, 32'h04, 4'h0);
    expect_register(ADDR_IRQ_RAW, 32'h04, "clear without strobes");
    write_register(ADDR_IRQ_STATUS, 32'h04);
    write_register(ADDR_IRQ_EN, 32'h00);
  endtask

  task automatic check_counters();
    longint value;
    // Five blocks, a snapshot, then a snapshot-and-clear that meets a sixth
    repeat (5) pulse("block");
    read_counter(ADDR_BLOCKS_DECODED, value);
    if (value != 0) fail("counter read before a snapshot is not the old snapshot");
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    read_counter(ADDR_BLOCKS_DECODED, value);
    if (value != 5) fail($sformatf("BLOCKS_DECODED snapshot %0d, expected 5", value));
    write_with_event(ADDR_CTRL, CTRL_SNAPSHOT_CLEAR, "block");
    read_counter(ADDR_BLOCKS_DECODED, value);
    if (value != 5) fail($sformatf("snapshot-and-clear gave %0d, expected 5", value));
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    read_counter(ADDR_BLOCKS_DECODED, value);
    if (value != 1) fail($sformatf("increment in the clear clock counted %0d, expected 1", value));

    // Wide increments and saturation
    status.dropped_beats <= 8'd200;
    @(posedge clk);
    status.dropped_beats <= 8'd0;
    @(posedge clk);
    force u_dut.u_dropped_beats.count = 48'hFFFF_FFFF_FF00;
    @(posedge clk);
    release u_dut.u_dropped_beats.count;
    status.dropped_beats <= 8'd255;
    @(posedge clk);
    status.dropped_beats <= 8'd7;
    @(posedge clk);
    status.dropped_beats <= 8'd0;
    @(posedge clk);
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    read_counter(ADDR_DROPPED, value);
    if (value != 64'h0000_FFFF_FFFF_FFFF)
      fail($sformatf("OUT_DROPPED_BEATS %h did not saturate", value));
    write_register(ADDR_CTRL, CTRL_SNAPSHOT_CLEAR);
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    read_counter(ADDR_DROPPED, value);
    if (value != 0) fail("clear left a count");
  endtask

  task automatic check_block_counts();
    logic [31:0] raw;
    write_register(ADDR_CTRL, CTRL_SNAPSHOT_CLEAR);
    write_register(ADDR_IRQ_STATUS, 32'hFF);
    reference_counts   = no_counts();
    reference_snapshot = no_counts();

    // Blocks with their corrections, then a snapshot that meets one more
    for (int block = 0; block < 6; block++) begin
      random_block(block % 3 == 1);
      pulse("block");
      reference_clock(1'b1, 1'b0, 1'b0);
    end
    random_block(1'b0);
    write_with_event(ADDR_CTRL, CTRL_SNAPSHOT, "block");
    reference_clock(1'b1, 1'b1, 1'b0);
    compare_decoder_counters("snapshot with a block in its clock");
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    reference_clock(1'b0, 1'b1, 1'b0);
    compare_decoder_counters("snapshot after that block");

    // A flagged block in the clock of a snapshot-and-clear starts the new period
    random_block(1'b1);
    write_with_event(ADDR_CTRL, CTRL_SNAPSHOT_CLEAR, "block");
    reference_clock(1'b1, 1'b1, 1'b1);
    compare_decoder_counters("snapshot-and-clear with a block in its clock");
    read_register(ADDR_IRQ_RAW, raw);
    if (!raw[0]) fail("UNCORRECTABLE not raised by a flagged block");
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    reference_clock(1'b0, 1'b1, 1'b0);
    compare_decoder_counters("new period after a clear with a block");

    // CORR counters saturate on their own while BLOCKS_DECODED goes on
    force u_dut.g_core_counters[1].u_ones.count = 48'(NEAR_LIMIT);
    force u_dut.g_core_counters[2].u_zeros.count = 48'(COUNT_MAX);
    @(posedge clk);
    release u_dut.g_core_counters[1].u_ones.count;
    release u_dut.g_core_counters[2].u_zeros.count;
    reference_counts.ones[1]  = NEAR_LIMIT;
    reference_counts.zeros[2] = COUNT_MAX;
    random_block(1'b0);
    next_block.ones[1]  = BLOCK_MAX;
    next_block.zeros[2] = 1;
    pulse("block");
    reference_clock(1'b1, 1'b0, 1'b0);
    random_block(1'b1);
    write_with_event(ADDR_CTRL, CTRL_SNAPSHOT, "block");
    reference_clock(1'b1, 1'b1, 1'b0);
    compare_decoder_counters("saturated counters");
    random_block(1'b0);
    write_with_event(ADDR_CTRL, CTRL_SNAPSHOT_CLEAR, "block");
    reference_clock(1'b1, 1'b1, 1'b1);
    compare_decoder_counters("saturated counters at a clear with a block");
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    reference_clock(1'b0, 1'b1, 1'b0);
    compare_decoder_counters("new period after saturation");

    next_block = no_block();
    write_register(ADDR_CTRL, CTRL_SNAPSHOT_CLEAR);
    write_register(ADDR_IRQ_STATUS, 32'hFF);
  endtask

  // pwdata carries nothing in a read, so it may move between the phases
  task automatic check_read_pwdata();
    logic [31:0] data;
    logic error;
    u_apb.read_driving(ADDR_ID, 32'h1234_5678, 32'h9ABC_DEF0, data, error);
    if (data !== 32'hCFEC_0100 || error)
      fail($sformatf("ID reads %h with pslverr %0d when pwdata moves", data, error));
  endtask

  task automatic check_presetn();
    logic [31:0] data;
    logic error;
    bit completed;
    write_register(12'h014, 32'h0001_1111);
    write_register(ADDR_IRQ_EN, 32'hFF);
    pulse("truncation");
    // A transfer started in reset does not complete
    presetn <= 1'b0;
    u_apb.start(1'b0, ADDR_ID, 32'h0, 4'h0, 3'b000);
    completed = 1'b0;
    repeat (5) begin
      @(posedge clk);
      if (pready) completed = 1'b1;
    end
    if (completed) fail("pready high in presetn");
    u_apb.release_bus();
    presetn <= 1'b1;
    // An access in the first clock after reset
    u_apb.read(ADDR_ID, data, error);
    if (data != 32'hCFEC_0100 || error) fail("first access after presetn failed");
    check_reset_values();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    clock_count = 0;
    presetn = 1'b0;
    u_apb.idle();
    next_block = no_block();
    status.block_decoded = 1'b0;
    status.frame_boundary = 1'b0;
    status.truncation = 1'b0;
    status.dropped_beats = '0;
    status.lane_locked = '0;
    status.core_fault = '0;
    status.id_alarm = '0;
    status.core_id = '0;
    status.deskew_synced = 1'b0;
    status.lock_lost = '0;
    status.fault_entered = '0;
    status.skew_overflow = 1'b0;
    status.resync = 1'b0;
    status.noise_var = '0;
    status.ber_sample_event = 1'b0;
    status.ber_margin_count = '0;
    status.ber_sample_count = '0;
    status.corrected_ones = '0;
    status.corrected_zeros = '0;
    status.block_uncorrectable = 1'b0;
    status.frame_out = 1'b0;
    repeat (4) @(posedge clk);
    presetn <= 1'b1;

    // +read_pwdata runs the moving-pwdata read alone
    check_read_pwdata();
    if ($test$plusargs("read_pwdata")) begin
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("PASS");
      $finish;
    end

    check_reset_values();
    check_access_types();
    check_unmapped();
    check_noise_var();
    check_apply();
    check_interrupts();
    check_counters();
    check_block_counts();
    check_presetn();

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
