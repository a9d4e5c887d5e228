// ============================================================================
// pa_mult.sv : two-stage multiplier built from registered pieces
// ============================================================================

module pa_mult #(
    parameter int unsigned A_W      = 32,
    parameter int unsigned B_W      = 16,
    parameter bit          A_SIGNED = 1'b1,
    parameter bit          B_SIGNED = 1'b0,
    parameter int unsigned PIECE_W  = 24
) (
    input  logic               clk,
    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    output logic [A_W+B_W-1:0] p
);

  localparam int unsigned APieces = (A_W + PIECE_W - 1) / PIECE_W;
  localparam int unsigned BPieces = (B_W + PIECE_W - 1) / PIECE_W;
  localparam int unsigned AExtW = APieces * PIECE_W;
  localparam int unsigned BExtW = BPieces * PIECE_W;
  localparam int unsigned PartW = 2 * PIECE_W + 2;
  localparam int unsigned ProdW = A_W + B_W;

  typedef logic signed [PIECE_W:0] piece_t;
  typedef logic signed [PartW-1:0] part_t;

  logic   [AExtW-1:0] a_ext;
  logic   [BExtW-1:0] b_ext;
  piece_t             a_piece[APieces];
  piece_t             b_piece[BPieces];
  part_t              part   [APieces] [BPieces];

  // ==========================================================================
  // Operand pieces
  // ==========================================================================
  // Every piece is a signed number one bit wider than PIECE_W. Only the top
  // piece of a signed operand carries the sign, so each partial product is
  // exact and the weighted sum is the full product.
  always_comb begin
    for (int bit_index = 0; bit_index < AExtW; bit_index++) begin
      a_ext[bit_index] = (bit_index < A_W) ? a[bit_index] : (A_SIGNED && a[A_W-1]);
    end
    for (int bit_index = 0; bit_index < BExtW; bit_index++) begin
      b_ext[bit_index] = (bit_index < B_W) ? b[bit_index] : (B_SIGNED && b[B_W-1]);
    end
  end

  for (genvar i = 0; i < APieces; i++) begin : g_a_piece
    logic top_sign;
    assign top_sign   = A_SIGNED && (i == APieces - 1) && a_ext[i*PIECE_W+PIECE_W-1];
    assign a_piece[i] = {top_sign, a_ext[i*PIECE_W+:PIECE_W]};
  end

  for (genvar j = 0; j < BPieces; j++) begin : g_b_piece
    logic top_sign;
    assign top_sign   = B_SIGNED && (j == BPieces - 1) && b_ext[j*PIECE_W+PIECE_W-1];
    assign b_piece[j] = {top_sign, b_ext[j*PIECE_W+:PIECE_W]};
  end

  // ==========================================================================
  // Stage 1: partial products
  // ==========================================================================
  for (genvar i = 0; i < APieces; i++) begin : g_row
    for (genvar j = 0; j < BPieces; j++) begin : g_col
      always_ff @(posedge clk) begin
        part[i][j] <= PartW'(a_piece[i] * b_piece[j]);
      end
    end
  end

  // ==========================================================================
  // Stage 2: weighted sum
  // ==========================================================================
  always_ff @(posedge clk) begin
    logic signed [ProdW-1:0] sum;
    sum = '0;
    for (int i = 0; i < APieces; i++) begin
      for (int j = 0; j < BPieces; j++) begin
        sum = sum + (ProdW'(part[i][j]) << ((i + j) * PIECE_W));
      end
    end
    p <= sum;
  end

endmodule
