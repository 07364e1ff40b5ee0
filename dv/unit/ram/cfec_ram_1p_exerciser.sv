// Random traffic on one one-port RAM wrapper against an associative array.
module cfec_ram_1p_exerciser #(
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

  logic                     enable;
  logic                     write_enable;
  logic [ADDRESS_WIDTH-1:0] address;
  logic [        WIDTH-1:0] write_data;
  logic [        WIDTH-1:0] read_data;

  cfec_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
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
    enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int choice;

      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          $error("ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
        end
      end

      choice = $urandom_range(99);
      enable = choice < 80;
      write_enable = choice < 40 || choice >= 90;
      address = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
      write_data = random_word();

      // Read data holds through idle cycles and is undefined after a write
      if (enable && write_enable) begin
        model[int'(address)] = write_data;
        expect_valid = 1'b0;
      end else if (enable) begin
        expect_valid = model.exists(int'(address));
        if (expect_valid) expected = model[int'(address)];
      end
    end

    @(negedge clk);
    enable = 1'b0;
    done   = 1'b1;
  end

endmodule
