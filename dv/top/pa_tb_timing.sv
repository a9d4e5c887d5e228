// ============================================================================
// pa_tb_timing.sv : Display timing reference for the panel sinks
// ============================================================================

module pa_tb_timing
  import pa_tb_pkg::*;
(
    input  logic clk_disp,
    input  logic rst_disp_n,
    input  logic rst_core_n,
    input  logic pix0_valid,
    input  logic pix0_sof,
    input  logic pix1_valid,
    input  logic pix1_sof,
    output logic ref_running,
    output logic ref_anchored,
    output logic ref_reset,
    output logic ref_grace,
    output int   ref_frame,
    output int   ref_line,
    output int   ref_col
);

  // The DUT may start its frame this many display clocks after the reference
  // estimate, because DISP_EN and the reset release cross a synchronizer.
  localparam int ANCHOR_EARLY = 4;
  localparam int ANCHOR_LATE = 64;
  localparam int STOP_GRACE = 8;

  logic reset_seen;
  logic reset_seen_prev;
  bit running;
  bit anchored;
  int frame;
  int line;
  int col;
  int grace;
  longint cycle_ps;
  int edges;

  initial begin
    reset_seen = 1'b0;
    reset_seen_prev = 1'b0;
    running = 1'b0;
    anchored = 1'b0;
    frame = -1;
    line = 0;
    col = 0;
    grace = 0;
    cycle_ps = 0;
    edges = 0;
    ref_running = 1'b0;
    ref_anchored = 1'b0;
    ref_reset = 1'b1;
    ref_grace = 1'b0;
    ref_frame = -1;
    ref_line = 0;
    ref_col = 0;
  end

  // ==========================================================================
  // Position of the clock that ends at this edge
  // ==========================================================================

  always @(posedge clk_disp) begin
    bit in_reset;
    bit enabled;
    int blank;

    if (!case_loaded) begin
      cycle_ps = now_ps();
    end else begin
      blank = tb_case.blank_lines();

      // Outputs of this clock are idle if the reset was sampled at its start
      // or is low during it, because the streams are gated by the reset too
      in_reset = !reset_seen || !rst_disp_n;
      enabled = ctrl_disp_en && rst_core_n;

      if (grace > 0) grace--;

      if (in_reset) begin
        if (running) tb_note("display reference stopped by display reset");
        running  = 1'b0;
        anchored = 1'b0;
      end else if (running && !enabled) begin
        running = 1'b0;
        anchored = 1'b0;
        grace = STOP_GRACE;
        tb_note("display reference stopped, DISP_EN clear");
      end else if (running) begin
        col++;
        if (col == tb_case.htot) begin
          col = 0;
          line++;
          if (line == tb_case.vtot) begin
            line = 0;
            frame++;
            frame_start_ps[frame] = cycle_ps;
          end
        end
      end else if (enabled) begin
        running = 1'b1;
        anchored = 1'b0;
        line = 0;
        col = 0;
        frame++;
        frame_start_ps[frame] = cycle_ps;
        tb_note($sformatf("display reference starts frame %0d (estimate)", frame));
      end

      // Align to the first start of frame seen on either stream
      if (edges < 2) edges++;
      else if ((pix0_valid && pix0_sof) || (pix1_valid && pix1_sof)) begin
        if (!running) begin
          if (grace == 0) tb_error("start of frame while the display timing is stopped");
        end else if (!anchored) begin
          automatic int delta = line * tb_case.htot + col - blank * tb_case.htot;
          if (delta < -ANCHOR_EARLY || delta > ANCHOR_LATE) begin
            tb_error($sformatf("first start of frame %0d clocks from the expected position", delta
                     ));
          end
          line = blank;
          col = 0;
          anchored = 1'b1;
          frame_start_ps[frame] = cycle_ps - longint'(blank) * tb_case.htot * DISP_PERIOD_PS;
          tb_note($sformatf(
                  "display reference anchored in frame %0d, offset %0d clocks", frame, delta));
        end
      end

      disp_frame = frame;
      disp_line = line;
      disp_col = col;
      disp_running = running;
      disp_anchored = anchored;

      ref_running <= running;
      ref_anchored <= anchored;
      ref_reset <= in_reset || (reset_seen && !reset_seen_prev);
      ref_grace <= grace > 0;
      ref_frame <= frame;
      ref_line <= line;
      ref_col <= col;

      cycle_ps = now_ps();
    end

    reset_seen_prev = reset_seen;
    reset_seen = rst_disp_n;
  end

endmodule
