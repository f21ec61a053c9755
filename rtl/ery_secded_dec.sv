module ery_secded_dec #(
    parameter  int unsigned DATA_W  = 49,
    localparam int unsigned CHECK_R = ery_pkg::secded_r(DATA_W),
    localparam int unsigned CODE_W  = ery_pkg::secded_w(DATA_W)
) (
    input  logic [CODE_W-1:0] codeword,
    output logic [DATA_W-1:0] data,
    output logic [ CHECK_R:0] syndrome,
    output logic              err_any,
    output logic              err_single,
    output logic              err_double
);

  typedef logic [CHECK_R-1:0][DATA_W-1:0] masks_t;
  typedef logic [DATA_W-1:0][CHECK_R-1:0] columns_t;

  // column of data bit j is the (j+1)-th integer from 3 up that is not a power of two
  function automatic columns_t data_columns();
    columns_t columns;
    int unsigned column;
    column = 3;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((column & (column - 1)) == 0) column++;
      columns[j] = CHECK_R'(column);
      column++;
    end
    return columns;
  endfunction

  function automatic masks_t check_masks(columns_t columns);
    masks_t masks;
    for (int unsigned i = 0; i < CHECK_R; i++) begin
      for (int unsigned j = 0; j < DATA_W; j++) begin
        masks[i][j] = columns[j][i];
      end
    end
    return masks;
  endfunction

  localparam columns_t COLUMNS = data_columns();
  localparam masks_t MASKS = check_masks(COLUMNS);

  logic [ DATA_W-1:0] data_in;
  logic [CHECK_R-1:0] check_in;
  logic [CHECK_R-1:0] check_sum;
  logic               parity;
  logic [ DATA_W-1:0] flip;
  logic               check_hit;
  logic               correctable;

  assign data_in  = codeword[DATA_W-1:0];
  assign check_in = codeword[DATA_W+:CHECK_R];

  // syndrome and overall parity
  for (genvar i = 0; i < CHECK_R; i++) begin : g_syndrome
    assign check_sum[i] = ^(data_in & MASKS[i]) ^ check_in[i];
  end

  assign parity   = ^codeword;
  assign syndrome = {parity, check_sum};

  // locate a single error
  for (genvar j = 0; j < DATA_W; j++) begin : g_flip
    assign flip[j] = (check_sum == COLUMNS[j]);
  end

  assign check_hit = (check_sum & (check_sum - 1'b1)) == '0;
  assign correctable = check_hit || (|flip);

  assign data = parity ? (data_in ^ flip) : data_in;
  assign err_any = parity || (|check_sum);
  assign err_single = parity && correctable;
  assign err_double = (|check_sum && !parity) || (parity && !correctable);

  // the decoder has no clock, so its checks are deferred to the end of each time step and skip a
  // codeword that is still unknown, such as a RAM output before its first read
`ifndef SYNTHESIS
  logic known;
  assign known = !$isunknown(codeword);

  single_and_double_exclusive :
  assert final (!known || !(err_single && err_double));

  any_error_has_a_class :
  assert final (!known || err_any == (err_single || err_double));

  clean_codeword_passes_data :
  assert final (!known || err_any || data == data_in);

  single_error_flips_at_most_one_bit :
  assert final (!known || $countones(flip) <= 1);
`endif

endmodule
