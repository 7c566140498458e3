// Signed multiplier built from radix-4 Booth rows, a carry-save tree and a ripple-carry add.
module bgm_mul #(
    parameter int A_W = 17,  // multiplicand
    parameter int B_W = 16,  // recoded operand, even
    parameter int P_W = A_W + B_W  // fewer keeps only the low bits of the product
) (
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int DIGITS = B_W / 2;
  localparam int ROWS = DIGITS + 1;  // one per digit, then the last negation bit and the constant
  localparam int ROW_W = A_W + 1;  // the digit times the multiplicand, before the negation bit

  typedef logic [P_W-1:0] word_t;

  // Each row is stored with its sign bit inverted and without sign extension, which adds
  // 2^(ROW_W-1) to the row. The constant takes those offsets back out.
  function automatic word_t sign_offsets();
    word_t offset;
    offset = '0;
    for (int j = 0; j < DIGITS; j++) offset = offset - (word_t'(1) << (ROW_W - 1 + 2 * j));
    return offset;
  endfunction

  localparam word_t SIGN_OFFSETS = sign_offsets();

  function automatic int rows_at(input int level);
    int count;
    count = ROWS;
    for (int l = 0; l < level; l++) count = count - count / 3;
    return count;
  endfunction

  function automatic int tree_levels();
    int levels;
    levels = 0;
    while (rows_at(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int LEVELS = tree_levels();

  // BOOTH ROWS
  // The +1 of a negated row goes into the free low bits of the next row. The last one shares a row
  // with the sign constant, whose lowest bit lies above it.
  word_t [ROWS-1:0] rows;

  always_comb begin
    logic [B_W:0] recoded;
    logic [2:0] group;
    logic signed [ROW_W-1:0] digit_product;
    logic negate;
    logic [ROW_W-1:0] row_bits;

    recoded = {i_b, 1'b0};
    rows = '0;
    for (int j = 0; j < DIGITS; j++) begin
      group = recoded[2*j+:3];
      case (group)
        3'b001, 3'b010, 3'b101, 3'b110: digit_product = ROW_W'(i_a);
        3'b011, 3'b100: digit_product = ROW_W'(i_a) <<< 1;
        default: digit_product = '0;
      endcase
      negate = group[2] && group != 3'b111;
      row_bits = negate ? ~digit_product : digit_product;
      row_bits[ROW_W-1] = ~row_bits[ROW_W-1];
      rows[j] = rows[j] | (word_t'(row_bits) << (2 * j));
      rows[j+1] = rows[j+1] | (word_t'(negate) << (2 * j));
    end
    rows[ROWS-1] = rows[ROWS-1] | SIGN_OFFSETS;
  end

  // CARRY-SAVE TREE
  word_t [LEVELS:0][ROWS-1:0] tree;

  always_comb begin
    tree = '0;
    tree[0] = rows;
    for (int l = 0; l < LEVELS; l++) begin
      for (int k = 0; k < rows_at(l) / 3; k++) begin
        tree[l+1][2*k] = tree[l][3*k] ^ tree[l][3*k+1] ^ tree[l][3*k+2];
        tree[l+1][2*k+1] = ((tree[l][3*k] & tree[l][3*k+1]) | (tree[l][3*k] & tree[l][3*k+2]) |
                            (tree[l][3*k+1] & tree[l][3*k+2])) << 1;
      end
      for (int k = 3 * (rows_at(l) / 3); k < rows_at(l); k++) begin
        tree[l+1][k-rows_at(l)/3] = tree[l][k];
      end
    end
  end

  // FINAL ADD
  // A ripple carry still fits a stage at 360 MHz.
  assign o_p = P_W'(bgm_arith_pkg::ripple_sum(
      bgm_arith_pkg::bgm_ripple_t'(tree[LEVELS][0]),
      bgm_arith_pkg::bgm_ripple_t'(tree[LEVELS][1]),
      1'b0
  ));

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_even_width :
    assert (B_W % 2 == 0 && B_W >= 4 && A_W >= B_W - 1 && P_W <= A_W + B_W && P_W > B_W)
    else $fatal(1, "B_W must be even, at least 4 and at most A_W + 1, and P_W above B_W");
    a_ripple_width :
    assert (P_W <= bgm_arith_pkg::RIPPLE_W)
    else $fatal(1, "P_W must not exceed the width of the ripple adder");
  end
`endif

endmodule
