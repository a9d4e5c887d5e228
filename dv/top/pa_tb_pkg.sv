// ============================================================================
// pa_tb_pkg.sv : Top-level testbench case data and shared state
// ============================================================================

package pa_tb_pkg;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int EYES = 2;
  localparam longint CORE_PERIOD_PS = 3125;
  localparam longint DISP_PERIOD_PS = 4310;
  localparam int MEM_WORD_BITS = 21;
  localparam int SLICE_LINES = 32;
  localparam int COUNTERS = 25;
  localparam int ALL_COUNTERS = 32;
  localparam int ERROR_LIMIT = 40;
  // Shortest legal time from one frame start to the next, in display clocks
  localparam int MIN_FRAME_CLOCKS = 300;

  // AXI IDs
  localparam int AXI_IDS = 64;
  localparam int LAYERS = 3;
  localparam int ID_LAYER_FIRST = 58;
  localparam int ID_LAYER_LAST = 60;
  localparam int ID_UNUSED_FIRST = 61;
  localparam int ID_UNUSED_LAST = 62;
  localparam int LAYER_READS_MAX = 16;

  // Capacities that differ in the reduced build
`ifdef PA_REDUCED
  localparam int ID_TILE_LAST = 31;
  localparam int DIR_SLOTS = 128;
  localparam int HDR_CACHE_LINES = 32;
`else
  localparam int ID_TILE_LAST = 47;
  localparam int DIR_SLOTS = 1024;
  localparam int HDR_CACHE_LINES = 128;
`endif

  // Global registers
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_VERSION = 16'h0004;
  localparam bit [15:0] REG_CTRL = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h000C;
  localparam bit [15:0] REG_DISP_HACT = 16'h0010;
  localparam bit [15:0] REG_DISP_HTOT = 16'h0014;
  localparam bit [15:0] REG_DISP_VACT = 16'h0018;
  localparam bit [15:0] REG_DISP_VTOT = 16'h001C;
  localparam bit [15:0] REG_LATCH_LEAD = 16'h0020;

  // Per-eye register offsets
  localparam bit [15:0] EYE_COMMIT = 16'h000;
  localparam bit [15:0] EYE_EB_BASE_HI = 16'h014;
  localparam bit [15:0] EYE_HDR_BASE_HI = 16'h01C;
  localparam bit [15:0] EYE_POSE_A = 16'h100;
  localparam bit [15:0] EYE_POSE_TAG = 16'h124;
  localparam bit [15:0] EYE_POSE_COMMIT = 16'h128;
  localparam bit [15:0] EYE_POSE_COMMITTED = 16'h12C;
  localparam bit [15:0] EYE_POSE_LATCHED0 = 16'h130;
  localparam bit [15:0] EYE_POSE_LATCHED1 = 16'h134;
  localparam bit [15:0] EYE_IRQ_STATUS = 16'h200;
  localparam bit [15:0] EYE_IRQ_ENABLE = 16'h204;
  localparam bit [15:0] EYE_CNT_CLEAR = 16'h300;
  localparam bit [15:0] EYE_COUNTER0 = 16'h400;
  localparam bit [15:0] EYE_DBG_CTRL = 16'h500;

  // Interrupt status bits
  localparam int IRQ_UNDERFLOW = 0;
  localparam int IRQ_TILE_ERR = 1;
  localparam int IRQ_HDR_ERR = 2;
  localparam int IRQ_MESH_ERR = 3;
  localparam int IRQ_LAYER_ERR = 4;
  localparam int IRQ_POSE_OVERRUN = 5;
  localparam int IRQ_FRAME_START = 6;
  localparam int IRQ_SLICE_LATCH = 7;
  localparam bit [31:0] IRQ_ALL = 32'h0000_00FF;

  // Counter indices
  localparam int CNT_FRAMES = 0;
  localparam int CNT_ABORTS = 1;
  localparam int CNT_UNDERFLOWS = 2;
  localparam int CNT_UNDERFLOW_PIXELS = 3;
  localparam int CNT_TILE_ERRORS = 4;
  localparam int CNT_HDR_ERRORS = 5;
  localparam int CNT_TILE_READS = 9;
  localparam int CNT_TILE_BEATS = 10;
  localparam int CNT_HDR_READS = 11;

  // AXI clients by ID pool
  typedef enum int {
    CLIENT_TILE   = 0,
    CLIENT_HEADER = 1,
    CLIENT_MESH   = 2,
    CLIENT_LAYER  = 3,
    CLIENT_DEBUG  = 4
  } client_e;

  localparam int CLIENTS = 5;

  function automatic client_e client_of_id(int id);
    if (id < 48) return CLIENT_TILE;
    if (id < 56) return CLIENT_HEADER;
    if (id < 58) return CLIENT_MESH;
    if (id < 63) return CLIENT_LAYER;
    return CLIENT_DEBUG;
  endfunction

  function automatic string client_name(int client);
    case (client)
      CLIENT_TILE:   return "tile";
      CLIENT_HEADER: return "header";
      CLIENT_MESH:   return "mesh";
      CLIENT_LAYER:  return "layer";
      default:       return "debug";
    endcase
  endfunction

  function automatic string counter_name(int index);
    case (index)
      0:       return "FRAMES";
      1:       return "ABORTS";
      2:       return "UNDERFLOWS";
      3:       return "UNDERFLOW_PIXELS";
      4:       return "TILE_ERRORS";
      5:       return "HDR_ERRORS";
      6:       return "MESH_ERRORS";
      7:       return "LAYER_ERRORS";
      8:       return "POSE_OVERRUNS";
      9:       return "TILE_READS";
      10:      return "TILE_BEATS";
      11:      return "HDR_READS";
      12:      return "MESH_BEATS";
      13:      return "LAYER_BEATS";
      14:      return "LOOKUPS";
      15:      return "MISSES";
      16:      return "PREFETCH_FILLS";
      17:      return "LOOKUP_STALLS";
      18:      return "TICKET_WAITS";
      19:      return "QUADS_OUT";
      20:      return "PF_LOOKUPS";
      21:      return "PF_DUPLICATES";
      22:      return "PF_LATE";
      23:      return "PF_RETRIES";
      24:      return "PF_RETRY_LOST";
      default: return $sformatf("counter %0d", index);
    endcase
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================

  function automatic bit [15:0] eye_base(int eye);
    return 16'(16'h1000 * (eye + 1));
  endfunction

  function automatic int shadow_offset(string name);
    case (name)
      "COMMIT":         return 'h000;
      "PREFETCH":       return 'h004;
      "EB_BASE_LO":     return 'h010;
      "EB_BASE_HI":     return 'h014;
      "HDR_BASE_LO":    return 'h018;
      "HDR_BASE_HI":    return 'h01C;
      "SRC_SIZE":       return 'h020;
      "BORDER_MODE":    return 'h024;
      "BORDER_COLOR":   return 'h028;
      "FALLBACK_COLOR": return 'h02C;
      "MESH_BASE_LO":   return 'h030;
      "MESH_BASE_HI":   return 'h034;
      "MESH_CTRL":      return 'h038;
      "DITHER":         return 'h03C;
      default:          ;
    endcase
    for (int layer = 1; layer <= 3; layer++) begin
      int base = 'h040 + 'h20 * (layer - 1);
      if (name == $sformatf("LAYER%0d_CTRL", layer)) return base;
      if (name == $sformatf("LAYER%0d_BASE_LO", layer)) return base + 'h4;
      if (name == $sformatf("LAYER%0d_BASE_HI", layer)) return base + 'h8;
      if (name == $sformatf("LAYER%0d_STRIDE", layer)) return base + 'hC;
      if (name == $sformatf("LAYER%0d_POS", layer)) return base + 'h10;
      if (name == $sformatf("LAYER%0d_SIZE", layer)) return base + 'h14;
    end
    return -1;
  endfunction

  // Addresses outside this map must answer with pslverr
  function automatic bit addr_mapped(bit [15:0] address);
    bit [15:0] word = {address[15:2], 2'b00};
    if (word <= REG_LATCH_LEAD) return 1'b1;
    for (int eye = 0; eye < EYES; eye++) begin
      int offset = int'(word) - int'(eye_base(eye));
      if (offset >= 0 && offset < 'h1000) begin
        if (offset == 'h000 || offset == 'h004) return 1'b1;
        if (offset >= 'h010 && offset <= 'h054) return 1'b1;
        if (offset >= 'h060 && offset <= 'h074) return 1'b1;
        if (offset >= 'h080 && offset <= 'h094) return 1'b1;
        if (offset >= 'h100 && offset <= 'h134) return 1'b1;
        if (offset == 'h200 || offset == 'h204 || offset == 'h300) return 1'b1;
        if (offset >= 'h400 && offset <= 'h47C) return 1'b1;
        if (offset >= 'h500 && offset <= 'h508) return 1'b1;
        if (offset >= 'h520 && offset <= 'h53C) return 1'b1;
        return 1'b0;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Seeded generator
  // ==========================================================================

  class pa_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    // Uniform in [low, high]
    function longint range(longint low, longint high);
      longint unsigned span;
      if (high <= low) return low;
      span = 64'(high - low + 1);
      return low + longint'(({32'h0, next()} * span) >> 32);
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Case description
  // ==========================================================================

  class pa_tb_pose;
    int frame;
    int slice;
    int coeff[9];
    int tag;
    bit has_lead;
    int lead;
  endclass

  class pa_tb_err;
    longint lo;
    longint hi;
    bit decerr;
    int first_frame;
    int last_frame;
  endclass

  class pa_tb_event;
    int frame;
    int line;
    longint length;
    bit flag;
  endclass

  // IRQ_ENABLE written at a point of a frame, or a W1C probe of SLICE_LATCH
  // placed a lead in core clocks before the latch cycle of a slice
  class pa_tb_irq_event;
    int frame;
    int line;
    bit [31:0] value;
  endclass

  class pa_tb_probe;
    int frame;
    int slice;
    int lead;
  endclass

  // DISP_EN cleared and set again at display clocks from the start of each
  // frame of a run
  class pa_tb_round;
    int first;
    int last;
    int clear_low;
    int clear_high;
    int set_low;
    int set_high;
  endclass

  // DIRECTORY debug reads started at core clocks about the swap cycle
  class pa_tb_dbg_sweep;
    int first;
    int last;
    int low;
    int high;
  endclass

  class pa_tb_eye_cfg;
    bit en;
    int reg_offset[$];
    bit [31:0] reg_value[$];
    pa_tb_pose poses[$];
    longint latency_min_ns = 150;
    longint latency_max_ns = 1000;
    bit reorder = 1'b1;
    bit interleave = 1'b1;
    int exokay_pct = 0;
    int ar_ready_pct = 70;
    int address_high = 0;
    pa_tb_irq_event irq_enables[$];
    pa_tb_probe probes[$];
    pa_tb_err errs[$];
    pa_tb_event stalls[$];
    pa_tb_event toggles[$];
    pa_tb_dbg_sweep dbg_sweeps[$];
    string expect_kind[int];
    string debug_reads_target = "";
    int debug_reads_low;
    int debug_reads_high;
    int shadow_frame[$];
    int shadow_reg[$];
    bit [31:0] shadow_value[$];
    int swap_lead[int];

    function bit has_shadow(int frame);
      foreach (shadow_frame[i]) if (shadow_frame[i] == frame) return 1'b1;
      return swap_lead.exists(frame);
    endfunction

    function bit [31:0] reg_get(int offset, bit [31:0] fallback);
      for (int i = reg_value.size() - 1; i >= 0; i--) begin
        if (reg_offset[i] == offset) return reg_value[i];
      end
      return fallback;
    endfunction
  endclass

  class pa_tb_case;
    int hact = 192;
    int htot = 200;
    int vact = 768;
    int vtot = 800;
    int lead = 200;
    int frames = 2;
    pa_tb_eye_cfg eye[EYES];
    pa_tb_event resets[$];
    pa_tb_event restarts[$];
    pa_tb_round rounds[$];
    int parse_errors;

    function new();
      for (int e = 0; e < EYES; e++) eye[e] = new();
    endfunction

    function int slices();
      return (vact + SLICE_LINES - 1) / SLICE_LINES;
    endfunction

    function int blank_lines();
      return vtot - vact;
    endfunction

    function void bad_line(string path, int number, string line);
      $display("ERROR case %s line %0d not understood: %s", path, number, line);
      parse_errors++;
    endfunction

    function void parse_line(string path, int number, string text);
      string line = text;
      string key, sub, name, kind;
      int eye_index, a, b, c, d, count;
      longint lo, hi;
      int values[14];

      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "#") begin
          line = line.substr(0, i - 1);
          break;
        end
      end
      if ($sscanf(line, "%s", key) != 1) return;

      case (key)
        "disp": begin
          if ($sscanf(line, "%s %d %d %d %d %d", key, hact, htot, vact, vtot, lead) != 6)
            bad_line(path, number, text);
        end
        "frames": begin
          if ($sscanf(line, "%s %d", key, frames) != 2) bad_line(path, number, text);
        end
        "eye": begin
          count = $sscanf(line, "%s %d %s", key, eye_index, sub);
          if (count != 3 || eye_index < 0 || eye_index >= EYES) begin
            bad_line(path, number, text);
          end else if (sub == "en") begin
            if ($sscanf(line, "%s %d %s %d", key, eye_index, sub, a) != 4)
              bad_line(path, number, text);
            else eye[eye_index].en = a != 0;
          end else if (sub == "reg") begin
            bit [31:0] value;
            if ($sscanf(
                    line, "%s %d %s %s %h", key, eye_index, sub, name, value
                ) != 5 || shadow_offset(
                    name
                ) < 0) begin
              bad_line(path, number, text);
            end else begin
              eye[eye_index].reg_offset.push_back(shadow_offset(name));
              eye[eye_index].reg_value.push_back(value);
            end
          end else begin
            bad_line(path, number, text);
          end
        end
        "pose": begin
          count = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
              key,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12]
          );
          if (count != 14 || values[0] < 0 || values[0] >= EYES) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_pose pose = new();
            pose.frame = values[1];
            pose.slice = values[2];
            for (int k = 0; k < 9; k++) pose.coeff[k] = values[3+k];
            pose.tag = values[12];
            eye[values[0]].poses.push_back(pose);
          end
        end
        "commit_lead": begin
          // An optional tag picks one of several commits of the slice
          count = $sscanf(line, "%s %d %d %d %d %d", key, eye_index, a, b, c, d);
          if ((count != 5 && count != 6) || eye_index < 0 || eye_index >= EYES) begin
            bad_line(path, number, text);
          end else begin
            bit found = 1'b0;
            foreach (eye[eye_index].poses[i]) begin
              if (eye[eye_index].poses[i].frame == a && eye[eye_index].poses[i].slice == b &&
                  (count == 5 || eye[eye_index].poses[i].tag == d)) begin
                eye[eye_index].poses[i].has_lead = 1'b1;
                eye[eye_index].poses[i].lead = c;
                found = 1'b1;
              end
            end
            if (!found) bad_line(path, number, text);
          end
        end
        "axi": begin
          // The simulator's $sscanf returns -1 when the line ends before
          // the format, so only a latency line is read with two values
          count = $sscanf(line, "%s %d %s %d", key, eye_index, sub, a);
          if (count != 4 || eye_index < 0 || eye_index >= EYES) bad_line(path, number, text);
          else if (sub == "latency") begin
            if ($sscanf(line, "%s %d %s %d %d", key, eye_index, sub, a, b) != 5)
              bad_line(path, number, text);
            else begin
              eye[eye_index].latency_min_ns = longint'(a);
              eye[eye_index].latency_max_ns = longint'(b);
            end
          end else if (sub == "high" && a >= 0 && a < 256) eye[eye_index].address_high = a;
          else if (sub == "reorder") eye[eye_index].reorder = a != 0;
          else if (sub == "exokay" && a >= 0 && a <= 100) eye[eye_index].exokay_pct = a;
          else if (sub == "ready" && a > 0 && a <= 100) eye[eye_index].ar_ready_pct = a;
          else if (sub == "interleave") eye[eye_index].interleave = a != 0;
          else bad_line(path, number, text);
        end
        "err": begin
          if ($sscanf(
                  line, "%s %d %h %h %s %d %d", key, eye_index, lo, hi, kind, a, b
              ) != 7 || eye_index < 0 || eye_index >= EYES ||
                  (kind != "slverr" && kind != "decerr")) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_err err = new();
            err.lo = lo;
            err.hi = hi;
            err.decerr = kind == "decerr";
            err.first_frame = a;
            err.last_frame = b;
            eye[eye_index].errs.push_back(err);
          end
        end
        "stall", "toggle": begin
          if ($sscanf(
                  line, "%s %d %d %d %d", key, eye_index, a, b, c
              ) != 5 || eye_index < 0 || eye_index >= EYES) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_event item = new();
            item.frame  = a;
            item.line   = b;
            item.length = longint'(c);
            if (key == "stall") eye[eye_index].stalls.push_back(item);
            else eye[eye_index].toggles.push_back(item);
          end
        end
        "irq": begin
          bit [31:0] value;
          if ($sscanf(
                  line, "%s %d %d %d %h", key, eye_index, a, b, value
              ) != 5 || eye_index < 0 || eye_index >= EYES) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_irq_event item = new();
            item.frame = a;
            item.line  = b;
            item.value = value;
            eye[eye_index].irq_enables.push_back(item);
          end
        end
        "w1c": begin
          if ($sscanf(
                  line, "%s %d %d %d %d", key, eye_index, a, b, c
              ) != 5 || eye_index < 0 || eye_index >= EYES) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_probe item = new();
            item.frame = a;
            item.slice = b;
            item.lead  = c;
            eye[eye_index].probes.push_back(item);
          end
        end
        "reset": begin
          if ($sscanf(
                  line, "%s %s %d %d %d", key, kind, a, b, c
              ) != 5 || (kind != "core" && kind != "disp")) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_event item = new();
            item.flag   = kind == "disp";
            item.frame  = a;
            item.line   = b;
            item.length = longint'(c);
            resets.push_back(item);
          end
        end
        "restart": begin
          if ($sscanf(line, "%s %d %d %d", key, a, b, c) != 4 || c < 1) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_event item = new();
            item.frame  = a;
            item.line   = b;
            item.length = longint'(c);
            restarts.push_back(item);
          end
        end
        "restart_at": begin
          // The set time keeps to the shortest legal frame
          if ($sscanf(
                  line, "%s %d %d %d %d %d %d", key, a, b, c, d, values[0], values[1]
              ) != 7 || a < 0 || b < a || c < 1 || d < c || values[0] <= d ||
                  values[0] < MIN_FRAME_CLOCKS || values[1] < values[0]) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_round item = new();
            item.first = a;
            item.last = b;
            item.clear_low = c;
            item.clear_high = d;
            item.set_low = values[0];
            item.set_high = values[1];
            rounds.push_back(item);
          end
        end
        "dbg_start": begin
          if ($sscanf(
                  line, "%s %d %d %d %d %d", key, eye_index, a, b, c, d
              ) != 6 || eye_index < 0 || eye_index >= EYES || a < 1 || b < a || d < c) begin
            bad_line(path, number, text);
          end else begin
            pa_tb_dbg_sweep item = new();
            item.first = a;
            item.last  = b;
            item.low   = c;
            item.high  = d;
            eye[eye_index].dbg_sweeps.push_back(item);
          end
        end
        "expect": begin
          if ($sscanf(
                  line, "%s %d %d %s", key, eye_index, a, kind
              ) != 4 || eye_index < 0 || eye_index >= EYES)
            bad_line(path, number, text);
          else eye[eye_index].expect_kind[a] = kind;
        end
        "shadow": begin
          bit [31:0] value;
          if ($sscanf(
                  line, "%s %d %d %s %h", key, eye_index, a, name, value
              ) != 5 || eye_index < 0 || eye_index >= EYES || shadow_offset(
                  name
              ) < 0) begin
            bad_line(path, number, text);
          end else begin
            eye[eye_index].shadow_frame.push_back(a);
            eye[eye_index].shadow_reg.push_back(shadow_offset(name));
            eye[eye_index].shadow_value.push_back(value);
          end
        end
        "commit_swap": begin
          if ($sscanf(
                  line, "%s %d %d %d", key, eye_index, a, b
              ) != 4 || eye_index < 0 || eye_index >= EYES)
            bad_line(path, number, text);
          else eye[eye_index].swap_lead[a] = b;
        end
        "debug_reads": begin
          if ($sscanf(
                  line, "%s %d %s %d %d", key, eye_index, kind, a, b
              ) != 5 || eye_index < 0 || eye_index >= EYES || kind != "hdr_cache" || a < 1 ||
                  b < a) begin
            bad_line(path, number, text);
          end else begin
            eye[eye_index].debug_reads_target = kind;
            eye[eye_index].debug_reads_low = a;
            eye[eye_index].debug_reads_high = b;
          end
        end
        // Read by the frame comparison only
        "amplify", "lead_min": ;
        default: bad_line(path, number, text);
      endcase
    endfunction

    function bit load(string path);
      int fd;
      int number = 0;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("ERROR cannot open case file %s", path);
        return 1'b0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        number++;
        parse_line(path, number, line);
      end
      $fclose(fd);
      return parse_errors == 0;
    endfunction
  endclass

  // ==========================================================================
  // Shared state
  // ==========================================================================

  pa_tb_case tb_case;
  bit case_loaded;
  longint unsigned seed = 1;
  string out_dir = ".";
  string case_dir = ".";
  int unsigned error_count;
  bit test_done;

  // Display position, published by the timing reference
  int disp_frame = -1;
  int disp_line;
  int disp_col;
  bit disp_running;
  bit disp_anchored;
  longint frame_start_ps[int];

  // Register state known to software
  bit ctrl_disp_en;
  bit ctrl_eye_en[EYES];
  longint ctrl_eye_change_ps[EYES];

  // Reset bookkeeping
  int core_reset_clocks;
  longint disp_reset_release_ps;
  int reset_frame[int];
  bit restart_frame[int];
  // Frames that started with the eye disabled, keyed by frame_key()
  bit eye_idle[int];

  // Per-frame results, keyed by frame_key()
  int stream_state[int];
  int stream_quads[int];
  // Trailing run of quads in the fallback color, per streamed frame
  int fallback_tail_quads[int];
  int underflow_irqs[int];
  longint bytes_read[int];
  bit stall_started[int];

  function automatic int frame_key(int eye, int frame);
    return eye * 1_000_000 + frame;
  endfunction

  // Signed so that differences of times can go negative
  function automatic longint now_ps();
    return longint'($time);
  endfunction

  function automatic void tb_error(string message);
    error_count++;
    $display("[%0t] ERROR %s", $time, message);
    $fflush();
    if (error_count >= ERROR_LIMIT) begin
      $display("[%0t] ERROR limit reached", $time);
      $display("TB FAIL %0d errors", error_count);
      $fatal(1, "error limit");
    end
  endfunction

  function automatic void tb_note(string message);
    $display("[%0t] %s", $time, message);
    $fflush();
  endfunction

  function automatic int active_line();
    return disp_line - tb_case.blank_lines();
  endfunction

  // Start time of a frame, predicted forward from the current one while the
  // timing runs; -1 when unknown
  function automatic longint frame_start_time(int frame);
    longint frame_ps;
    if (frame_start_ps.exists(frame)) return frame_start_ps[frame];
    if (!disp_running || disp_frame < 0 || frame < disp_frame) return -1;
    if (!frame_start_ps.exists(disp_frame)) return -1;
    frame_ps = longint'(tb_case.vtot) * tb_case.htot * DISP_PERIOD_PS;
    return frame_start_ps[disp_frame] + (frame - disp_frame) * frame_ps;
  endfunction

  // Display event of the latch of a slice
  function automatic longint latch_time(int frame, int slice);
    longint start = frame_start_time(frame);
    longint offset;
    if (start < 0) return -1;
    offset = longint'(tb_case.blank_lines() + SLICE_LINES * slice) * tb_case.htot - tb_case.lead;
    return start + offset * DISP_PERIOD_PS;
  endfunction

endpackage
