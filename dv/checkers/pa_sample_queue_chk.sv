// ============================================================================
// pa_sample_queue_chk.sv : record order and occupancy checks
// ============================================================================

module pa_sample_queue_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned COUNT_W = 10
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    discard,
    input logic                    in_valid,
    input logic                    in_ready,
    input quad_rec_t               in_data,
    input logic                    out_valid,
    input logic                    out_ready,
    input quad_rec_t               out_data,
    input logic      [COUNT_W-1:0] count
);

  quad_rec_t shadow[$];

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count <= SAMPLE_QUEUE_DEPTH)
  else $error("sample queue: %0d records", count);

  // Records leave exactly in the order they came in
  always @(posedge clk) begin
    if (!rst_n || discard) begin
      shadow.delete();
    end else begin
      if (out_valid && out_ready) begin
        a_order :
        assert (shadow.size() > 0 && out_data == shadow[0])
        else $error("sample queue: record out of order or unexpected");
        if (shadow.size() > 0) begin
          void'(shadow.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        shadow.push_back(in_data);
      end
    end
  end

  a_size :
  assert property (@(posedge clk) disable iff (!rst_n || discard) shadow.size() == int'(count))
  else $error("sample queue: count %0d with %0d records held", count, shadow.size());

  c_full :
  cover property (@(posedge clk) count == SAMPLE_QUEUE_DEPTH);

endmodule
