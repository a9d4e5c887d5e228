// ============================================================================
// pa_tb_panel.sv : Panel sink, stream timing checks and frame dump
// ============================================================================

module pa_tb_panel
  import pa_tb_pkg::*;
#(
    parameter int EYE = 0
) (
    input logic         clk_disp,
    input logic         pix_valid,
    input logic [119:0] pix_data,
    input logic         pix_sof,
    input logic         pix_sol,
    input logic         pix_eol,
    input logic         ref_running,
    input logic         ref_anchored,
    input logic         ref_reset,
    input logic         ref_grace,
    input int           ref_frame,
    input int           ref_line,
    input int           ref_col
);

  // The eye enable must be stable this long around frame start for the
  // stream decision to be checked.
  localparam longint ENABLE_MARGIN_PS = 32 * DISP_PERIOD_PS;

  logic valid_q;
  logic [119:0] data_q;
  logic sof_q;
  logic sol_q;
  logic eol_q;

  int edges;
  int dump_fd;
  int dump_frame;
  int frame_quads;
  int tail_quads;
  bit [29:0] fallback;
  bit streaming;
  bit enable_known;
  bit enable_at_start;

  initial begin
    valid_q = 1'b0;
    data_q = '0;
    sof_q = 1'b0;
    sol_q = 1'b0;
    eol_q = 1'b0;
    edges = 0;
    dump_fd = 0;
    dump_frame = -1;
    frame_quads = 0;
    tail_quads = 0;
    fallback = '0;
    streaming = 1'b0;
    enable_known = 1'b0;
    enable_at_start = 1'b0;
  end

  function automatic string tag();
    return $sformatf("eye %0d frame %0d line %0d clock %0d:", EYE, ref_frame, ref_line, ref_col);
  endfunction

  function automatic void close_dump(bit complete);
    if (dump_fd != 0) begin
      $fclose(dump_fd);
      dump_fd = 0;
      tb_note($sformatf(
              "eye %0d frame %0d %s, %0d quads",
              EYE,
              dump_frame,
              complete ? "complete" : "cut short",
              frame_quads
              ));
    end
    stream_state[frame_key(EYE, dump_frame)] = complete ? 2 : 1;
    stream_quads[frame_key(EYE, dump_frame)] = frame_quads;
    fallback_tail_quads[frame_key(EYE, dump_frame)] = tail_quads;
    streaming = 1'b0;
  endfunction

  // ==========================================================================
  // Stream check, one clock behind the timing reference
  // ==========================================================================

  always @(posedge clk_disp) begin
    bit active;
    bit first_active;
    bit last_active;
    int blank;

    if (edges < 3) edges++;
    if (case_loaded && edges >= 3) begin
      blank = tb_case.blank_lines();
      active = ref_running && ref_anchored && ref_line >= blank && ref_col < tb_case.hact;
      first_active = active && ref_line == blank && ref_col == 0;
      last_active = active && ref_line == tb_case.vtot - 1 && ref_col == tb_case.hact - 1;

      // Markers only with valid
      if (!valid_q && (sof_q || sol_q || eol_q))
        tb_error($sformatf("%s marker without valid", tag()));

      // Enable sampled at frame start
      if (ref_running && ref_line == 0 && ref_col == 0) begin
        automatic
        longint
        start_ps = frame_start_ps.exists(
            ref_frame
        ) ? frame_start_ps[ref_frame] : 0;
        enable_at_start = ctrl_eye_en[EYE];
        enable_known = ctrl_eye_change_ps[EYE] < start_ps - ENABLE_MARGIN_PS;
        if (enable_known && !enable_at_start) eye_idle[frame_key(EYE, ref_frame)] = 1'b1;
      end

      if (streaming && (ref_reset || !ref_running || ref_frame != dump_frame)) begin
        close_dump(1'b0);
      end

      if (ref_reset) begin
        if (valid_q) tb_error($sformatf("%s valid during or right after display reset", tag()));
      end else if (!ref_running) begin
        if (valid_q && !ref_grace)
          tb_error($sformatf("eye %0d valid while the display timing is stopped", EYE));
      end else if (!ref_anchored) begin
        if (valid_q) tb_error($sformatf("%s valid before the first start of frame", tag()));
      end else begin
        if (first_active) begin
          if (valid_q && sof_q) begin
            if (enable_known && !enable_at_start)
              tb_error($sformatf("%s frame streamed although the eye was disabled", tag()));
            streaming = 1'b1;
            frame_quads = 0;
            tail_quads = 0;
            fallback = 30'(tb_case.eye[EYE].reg_get('h02C, 32'h0));
            dump_frame = ref_frame;
            stream_state[frame_key(EYE, dump_frame)] = 1;
            dump_fd = $fopen($sformatf("%s/eye%0d_frame%0d.hex", out_dir, EYE, ref_frame), "w");
            if (dump_fd == 0) tb_error($sformatf("cannot open dump of eye %0d", EYE));
          end else if (valid_q) begin
            tb_error($sformatf("%s first active clock without sof", tag()));
          end else if (enable_known && enable_at_start) begin
            tb_error($sformatf("%s frame not streamed although the eye was enabled", tag()));
          end
        end

        if (streaming) begin
          if (active) begin
            if (!valid_q) tb_error($sformatf("%s valid low in an active clock", tag()));
            if (sof_q != first_active) tb_error($sformatf("%s sof is %0b", tag(), sof_q));
            if (sol_q != (ref_col == 0)) tb_error($sformatf("%s sol is %0b", tag(), sol_q));
            if (eol_q != (ref_col == tb_case.hact - 1))
              tb_error($sformatf("%s eol is %0b", tag(), eol_q));
            if (valid_q) begin
              frame_quads++;
              if (data_q == {4{fallback}}) tail_quads++;
              else tail_quads = 0;
              if (dump_fd != 0) $fwrite(dump_fd, "%030h\n", data_q);
            end
          end else if (valid_q) begin
            tb_error($sformatf("%s valid high in blanking", tag()));
          end
          if (last_active) begin
            if (frame_quads != tb_case.hact * tb_case.vact)
              tb_error($sformatf(
                       "eye %0d frame %0d has %0d quads, expected %0d",
                       EYE,
                       dump_frame,
                       frame_quads,
                       tb_case.hact * tb_case.vact
                       ));
            close_dump(frame_quads == tb_case.hact * tb_case.vact);
          end
        end else if (valid_q) begin
          tb_error($sformatf("%s valid high in a frame that is not streamed", tag()));
        end
      end
    end

    valid_q <= pix_valid;
    data_q  <= pix_data;
    sof_q   <= pix_sof;
    sol_q   <= pix_sol;
    eol_q   <= pix_eol;
  end

  final begin
    if (streaming) close_dump(1'b0);
  end

endmodule
