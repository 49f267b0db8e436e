module kmap_secded_enc #(
    parameter integer DATA_W = 183,
    parameter integer CHK_W  = 9
) (
    input  wire [DATA_W-1:0] secded_data,
    output wire [ CHK_W-1:0] secded_chk
);

  localparam integer HAM_W = CHK_W - 1;

  // hamming position of data bit: skip 0, 1 and the powers of two
  function integer secded_pos;
    input integer bit_index;
    integer position;
    integer count;
    begin
      position = 2;
      count = -1;
      while (count < bit_index) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) begin
          count = count + 1;
        end
      end
      secded_pos = position;
    end
  endfunction

  function [DATA_W-1:0] secded_mask;
    input integer check_index;
    integer bit_index;
    begin
      secded_mask = {DATA_W{1'b0}};
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        secded_mask[bit_index] = ((secded_pos(bit_index) >> check_index) & 1) != 0;
      end
    end
  endfunction

  wire [HAM_W-1:0] secded_ham;

  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = secded_mask(check);
      assign secded_ham[check] = ^(secded_data & MASK);
    end
  endgenerate

  assign secded_chk = {^{secded_data, secded_ham}, secded_ham};

endmodule
