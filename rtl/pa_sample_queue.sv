// ============================================================================
// pa_sample_queue.sv : in-order quad record queue
// ============================================================================

module pa_sample_queue
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned DEPTH = SAMPLE_QUEUE_DEPTH
) (
    input  logic            clk,
    input  logic            rst_n,
           pa_frame_if.unit frame,
           pa_rec_if.dst    rec_in,
           pa_rec_if.src    rec_out,
    output logic            busy
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic              discard;
  logic [CountW-1:0] count;

  // An abort is held until the next flush, so the queue stays empty
  assign discard = frame.flush || frame.abort;

  pa_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(QUAD_REC_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (rec_in.valid),
      .in_ready (rec_in.ready),
      .in_data  (rec_in.data),
      .out_valid(rec_out.valid),
      .out_ready(rec_out.ready),
      .out_data (rec_out.data),
      .count    (count)
  );

  assign busy = count != '0;

endmodule
