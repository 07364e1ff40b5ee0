interface cfec_apb_driver
  import cfec_pkg::*;
(
    input  logic                  clk,
    input  logic                  presetn,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  // Every task below writes each signal at most once per clock, and a transfer
  // ends with an idle clock, because Verilator 5.052 can lose the later of two
  // nonblocking writes to one signal in one time step when they come from
  // tasks called in a loop.

  task automatic idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask

  // READ DATA NOISE
  // A read drives a new pwdata in each phase and pstrb low, because APB4
  // leaves pwdata free in reads. The values come from a xorshift sequence of
  // the driver's own, so the random streams of the testbenches stay as they
  // were.
  logic [APB_DATA_W-1:0] read_noise = 32'h2545_F491;

  function automatic logic [APB_DATA_W-1:0] next_read_noise();
    read_noise ^= read_noise << 13;
    read_noise ^= read_noise >> 17;
    read_noise ^= read_noise << 5;
    return read_noise;
  endfunction

  // PHASES
  // In a read, value is pwdata of the setup phase
  task automatic setup(input logic writing, input logic [APB_ADDR_W-1:0] address,
                       input logic [APB_DATA_W-1:0] value, input logic [3:0] strobes);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= writing;
    paddr   <= address;
    pwdata  <= value;
    pstrb   <= writing ? strobes : 4'h0;
  endtask

  task automatic access_phase(input logic writing, input logic [APB_DATA_W-1:0] read_value);
    penable <= 1'b1;
    if (!writing) pwdata <= read_value;
  endtask

  task automatic start(input logic writing, input logic [APB_ADDR_W-1:0] address,
                       input logic [APB_DATA_W-1:0] value, input logic [3:0] strobes,
                       input logic [2:0] protection);
    pprot <= protection;
    setup(writing, address, writing ? value : next_read_noise(), strobes);
    @(posedge clk);
    access_phase(writing, next_read_noise());
  endtask

  // With stop_in_reset a transfer that presetn cuts returns at once with cut set
  task automatic complete(input bit stop_in_reset, output logic [APB_DATA_W-1:0] data,
                          output logic error, output bit cut);
    cut = 1'b0;
    do begin
      @(posedge clk);
      if (stop_in_reset && !presetn) begin
        cut = 1'b1;
        return;
      end
    end while (!pready);
    data  = prdata;
    error = pslverr;
  endtask

  task automatic release_bus();
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // TRANSFERS
  task automatic transfer(input logic writing, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] value, input logic [3:0] strobes,
                          input logic [2:0] protection, input bit stop_in_reset,
                          output logic [APB_DATA_W-1:0] data, output logic error, output bit cut);
    data  = '0;
    error = 1'b0;
    start(writing, address, value, strobes, protection);
    complete(stop_in_reset, data, error, cut);
    release_bus();
    if (!cut) @(posedge clk);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] value,
                       input logic [3:0] strobes, output logic error);
    logic [APB_DATA_W-1:0] data;
    bit cut;
    transfer(1'b1, address, value, strobes, 3'b000, 1'b0, data, error, cut);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                      output logic error);
    bit cut;
    transfer(1'b0, address, '0, 4'h0, 3'b000, 1'b0, data, error, cut);
  endtask

  // A read with the given pwdata in its setup and access phases
  task automatic read_driving(input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] setup_value,
                              input logic [APB_DATA_W-1:0] access_value,
                              output logic [APB_DATA_W-1:0] data, output logic error);
    bit cut;
    data  = '0;
    error = 1'b0;
    pprot <= 3'b000;
    setup(1'b0, address, setup_value, 4'h0);
    @(posedge clk);
    access_phase(1'b0, access_value);
    complete(1'b0, data, error, cut);
    release_bus();
    @(posedge clk);
  endtask

  // A setup phase follows each access phase with no idle clock between. pprot
  // keeps the value of the transfer before.
  task automatic back_to_back(input logic writing[], input logic [APB_ADDR_W-1:0] address[],
                              input logic [APB_DATA_W-1:0] value[], input bit stop_in_reset,
                              output logic [APB_DATA_W-1:0] data[], output logic error[],
                              output bit cut);
    data  = new[writing.size()];
    error = new[writing.size()];
    setup(writing[0], address[0], writing[0] ? value[0] : next_read_noise(), 4'hF);
    foreach (writing[k]) begin
      @(posedge clk);
      access_phase(writing[k], next_read_noise());
      complete(stop_in_reset, data[k], error[k], cut);
      if (cut) begin
        release_bus();
        return;
      end
      if (k + 1 < writing.size())
        setup(writing[k+1], address[k+1], writing[k+1] ? value[k+1] : next_read_noise(), 4'hF);
      else release_bus();
    end
    @(posedge clk);
  endtask

endinterface
