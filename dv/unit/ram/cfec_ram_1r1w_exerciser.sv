// Random traffic on one one-read one-write RAM wrapper against an associative array.
module cfec_ram_1r1w_exerciser #(
    parameter  int DEPTH         = 64,
    parameter  int WIDTH         = 32,
    parameter  int CYCLES        = 4000,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  logic                     read_enable;
  logic [ADDRESS_WIDTH-1:0] read_address;
  logic [        WIDTH-1:0] read_data;
  logic                     write_enable;
  logic [ADDRESS_WIDTH-1:0] write_address;
  logic [        WIDTH-1:0] write_data;

  cfec_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // REFERENCE
  logic [WIDTH-1:0] model        [int];
  logic             expect_valid;
  logic [WIDTH-1:0] expected;

  // STIMULUS AND CHECK
  // Requests change on the falling edge, so the rising edge between them
  // performs the access and the next falling edge sees its read data.
  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    expect_valid = 1'b0;
    read_enable = 1'b0;
    read_address = '0;
    write_enable = 1'b0;
    write_address = '0;
    write_data = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
        end
      end

      read_enable = $urandom_range(99) < 60;
      write_enable = $urandom_range(99) < 60;
      read_address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_address = $urandom_range(9) == 0 ? read_address :
          ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_data = random_word();

      // Read data holds until the next read, and a read of the word written in
      // the same clock is undefined
      if (read_enable) begin
        expect_valid = model.exists(int'(read_address)) &&
            !(write_enable && write_address == read_address);
        if (expect_valid) expected = model[int'(read_address)];
      end
      if (write_enable) begin
        model[int'(write_address)] = write_data;
      end
    end

    @(negedge clk);
    read_enable = 1'b0;
    write_enable = 1'b0;
    done = 1'b1;
  end

endmodule
