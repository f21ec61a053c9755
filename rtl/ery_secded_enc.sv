module ery_secded_enc #(
    parameter  int unsigned DATA_W  = 49,
    localparam int unsigned CHECK_R = ery_pkg::secded_r(DATA_W),
    localparam int unsigned CODE_W  = ery_pkg::secded_w(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] codeword
);

  typedef logic [CHECK_R-1:0][DATA_W-1:0] masks_t;

  // column of data bit j is the (j+1)-th integer from 3 up that is not a power of two
  function automatic masks_t check_masks();
    masks_t masks;
    int unsigned column;
    masks  = '0;
    column = 3;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      while ((column & (column - 1)) == 0) column++;
      for (int unsigned i = 0; i < CHECK_R; i++) begin
        masks[i][j] = column[i];
      end
      column++;
    end
    return masks;
  endfunction

  // the overall parity is taken from the data alone to keep the check trees off its path. a data bit
  // reaches it once directly and once per check bit that covers it, so only even-weight columns count
  function automatic logic [DATA_W-1:0] parity_mask(masks_t masks);
    logic [DATA_W-1:0] mask;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      mask[j] = 1'b1;
      for (int unsigned i = 0; i < CHECK_R; i++) begin
        mask[j] ^= masks[i][j];
      end
    end
    return mask;
  endfunction

  localparam masks_t MASKS = check_masks();
  localparam logic [DATA_W-1:0] PARITY_MASK = parity_mask(MASKS);

  logic [CHECK_R-1:0] check;

  for (genvar i = 0; i < CHECK_R; i++) begin : g_check
    assign check[i] = ^(data & MASKS[i]);
  end

  assign codeword = {^(data & PARITY_MASK), check, data};

  // the encoder has no clock, so its checks are deferred to the end of each time step and skip data
  // that is still unknown
`ifndef SYNTHESIS
  logic known;
  assign known = !$isunknown(data);

  codeword_has_even_parity :
  assert final (!known || !(^codeword));

  data_passes_unchanged :
  assert final (!known || codeword[DATA_W-1:0] == data);
`endif

endmodule
