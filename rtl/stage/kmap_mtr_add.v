module kmap_mtr_add #(
    parameter integer WIDTH = 32
) (
    add_a,
    add_b,
    add_cin,
    add_sum,
    add_cout
);

  localparam integer LEVELS = $clog2(WIDTH);

  input wire [WIDTH-1:0] add_a;
  input wire [WIDTH-1:0] add_b;
  input wire add_cin;
  output wire [WIDTH-1:0] add_sum;
  output wire add_cout;

  // Kogge-Stone prefix tree, level by level in one vector, because the
  // mapper builds ripple carries from the + operator.
  wire [WIDTH*(LEVELS+1)-1:0] add_g;
  wire [WIDTH*(LEVELS+1)-1:0] add_p;
  wire [WIDTH:0] add_carry;

  assign add_g[WIDTH-1:0] = add_a & add_b;
  assign add_p[WIDTH-1:0] = add_a ^ add_b;

  genvar level;
  genvar pos;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (pos = 0; pos < WIDTH; pos = pos + 1) begin : g_pos
        if (pos >= (1 << level)) begin : g_join
          assign add_g[WIDTH*(level+1)+pos] = add_g[WIDTH*level+pos] |
              (add_p[WIDTH*level+pos] & add_g[WIDTH*level+pos-(1<<level)]);
          assign add_p[WIDTH*(level+1)+pos] = add_p[WIDTH*level+pos] &
              add_p[WIDTH*level+pos-(1<<level)];
        end else begin : g_pass
          assign add_g[WIDTH*(level+1)+pos] = add_g[WIDTH*level+pos];
          assign add_p[WIDTH*(level+1)+pos] = add_p[WIDTH*level+pos];
        end
      end
    end
  endgenerate

  // carry into every bit
  assign add_carry = {
    add_g[WIDTH*LEVELS+:WIDTH] | (add_p[WIDTH*LEVELS+:WIDTH] & {WIDTH{add_cin}}), add_cin
  };
  assign add_sum = add_p[WIDTH-1:0] ^ add_carry[WIDTH-1:0];
  assign add_cout = add_carry[WIDTH];

endmodule
