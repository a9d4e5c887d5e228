// ============================================================================
// pa_gray_sync.sv : gray-coded counter crossing
// ============================================================================

module pa_gray_sync #(
    parameter int unsigned WIDTH  = 4,
    parameter int unsigned STAGES = 2
) (
    input  logic             src_clk,
    input  logic             src_active,
    input  logic             src_clear,
    input  logic [WIDTH-1:0] src_count,
    input  logic             dst_clk,
    input  logic             dst_active,
    output logic [WIDTH-1:0] dst_count
);

  // src_count may step by at most one per source clock. The gray register is
  // sampled by the far side, so it is frozen while the source is held and
  // cleared only on src_clear. The reset handshake raises src_clear once the
  // destination is held or will be from its next clock, so a cleared value
  // never gets past the first destination stage.

  typedef logic [WIDTH-1:0] count_t;

  if (WIDTH < 2) begin : g_bad_width
    $error("pa_gray_sync needs at least two bits");
  end

  function automatic count_t to_gray(count_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic count_t from_gray(count_t value);
    count_t result;
    result[WIDTH-1] = value[WIDTH-1];
    for (int i = WIDTH - 2; i >= 0; i--) begin
      result[i] = result[i+1] ^ value[i];
    end
    return result;
  endfunction

  count_t gray;
  count_t gray_sync;

  // ==========================================================================
  // Source gray register
  // ==========================================================================
  always_ff @(posedge src_clk) begin
    if (src_clear) begin
      gray <= '0;
    end else if (src_active) begin
      gray <= to_gray(src_count);
    end
  end

  // ==========================================================================
  // Destination synchronizers and decode
  // ==========================================================================
  for (genvar i = 0; i < WIDTH; i++) begin : g_sync
    pa_sync_bit #(
        .STAGES     (STAGES),
        .RESET_VALUE(1'b0)
    ) u_sync (
        .clk  (dst_clk),
        .rst_n(dst_active),
        .d    (gray[i]),
        .q    (gray_sync[i])
    );
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_active) begin
      dst_count <= '0;
    end else begin
      dst_count <= from_gray(gray_sync);
    end
  end

endmodule
