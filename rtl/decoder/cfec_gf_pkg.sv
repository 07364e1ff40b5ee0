// Constant field tables of the BDD engines, built by constant functions.
package cfec_gf_pkg;
  import cfec_pkg::*;

  localparam int ENGINE_LATENCY = 6;  // advances from syndrome to decision

  // The logarithm of a nonzero element is 0 to 2^M-2, which leaves the code
  // 2^M-1 free. The root table uses it as the ratio index of S3 = 0.
  localparam int RATIO_OF_ZERO = FIELD_ORDER;
  localparam int LAST_LOCATOR_POSITION = CW_LEN - 2;
  localparam int PARITY_POSITION = CW_LEN - 1;

  typedef logic [M-1:0] log_t;

  // LOCATOR TABLE, INDEXED BY S1
  typedef struct packed {
    log_t position;  // codeword position whose locator is S1
    log_t neg_triple_log;  // -3 log S1 mod 2^M-1
  } locator_entry_t;

  // ROOT TABLE, INDEXED BY THE RATIO LOG
  // For c = S3/S1^3 + 1 the two roots of y^2 + y = c give the locators S1*y
  // and S1*(y+1).
  typedef struct packed {
    logic single;  // c = 0, so S3 = S1^3
    logic solvable;  // c != 0 and y^2 + y = c has roots
    log_t neg_log_root0;  // -log y mod 2^M-1
    log_t neg_log_root1;  // -log (y+1) mod 2^M-1
  } root_entry_t;

  typedef log_t [FIELD_SIZE-1:0] log_table_t;
  typedef locator_entry_t [FIELD_SIZE-1:0] locator_table_t;
  typedef root_entry_t [FIELD_SIZE-1:0] root_table_t;

  // (left + right) mod 2^M-1 for logs in 0 .. 2^M-2
  function automatic log_t log_add(input log_t left, input log_t right);
    logic [M:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum >= (M + 1)'(FIELD_ORDER)) ? log_t'(sum - (M + 1)'(FIELD_ORDER)) : log_t'(sum);
  endfunction

  function automatic log_t log_negate(input int value);
    return log_t'((FIELD_ORDER - (value % FIELD_ORDER)) % FIELD_ORDER);
  endfunction

  // TABLE BUILDERS
  function automatic log_table_t build_log_table();
    log_table_t table_out;
    gf_t power;
    table_out = '0;
    power = gf_t'(1);
    for (int exponent = 0; exponent < FIELD_ORDER; exponent++) begin
      table_out[power] = log_t'(exponent);
      power = gf_mul_alpha(power);
    end
    return table_out;
  endfunction

  function automatic locator_table_t build_locator_table();
    locator_table_t table_out;
    gf_t power;
    table_out = '0;
    power = gf_t'(1);
    for (int exponent = 0; exponent < FIELD_ORDER; exponent++) begin
      table_out[power].position = log_t'(LAST_LOCATOR_POSITION - exponent);
      table_out[power].neg_triple_log = log_negate(3 * exponent);
      power = gf_mul_alpha(power);
    end
    return table_out;
  endfunction

  function automatic root_table_t build_root_table();
    root_table_t table_out;
    log_table_t logs;
    gf_t half[FIELD_SIZE];
    logic has_half[FIELD_SIZE];
    gf_t ratio;
    gf_t constant;
    gf_t root;

    // y^2 + y takes every value of trace zero twice
    for (int value = 0; value < FIELD_SIZE; value++) begin
      has_half[value] = 1'b0;
      half[value] = '0;
    end
    for (int value = 0; value < FIELD_SIZE; value++) begin
      root = gf_t'(value);
      constant = gf_mul(root, root) ^ root;
      has_half[constant] = 1'b1;
      half[constant] = root;
    end

    logs = build_log_table();
    table_out = '0;
    ratio = gf_t'(1);
    for (int index = 0; index < FIELD_SIZE; index++) begin
      constant = (index == RATIO_OF_ZERO) ? gf_t'(1) : (ratio ^ gf_t'(1));
      table_out[index].single = (constant == '0);
      if (constant != '0 && has_half[constant]) begin
        root = half[constant];
        table_out[index].solvable = 1'b1;
        table_out[index].neg_log_root0 = log_negate(int'(logs[root]));
        table_out[index].neg_log_root1 = log_negate(int'(logs[root^gf_t'(1)]));
      end
      ratio = gf_mul_alpha(ratio);
    end
    return table_out;
  endfunction

  localparam log_table_t LOG_TABLE = build_log_table();
  localparam locator_table_t LOCATOR_TABLE = build_locator_table();
  localparam root_table_t ROOT_TABLE = build_root_table();

endpackage
