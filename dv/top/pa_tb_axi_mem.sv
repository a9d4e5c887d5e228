// ============================================================================
// pa_tb_axi_mem.sv : AXI4 read subordinate model of one eye
// ============================================================================

// ============================================================================
// Memory contents and per-client counts shared with the CPU model
// ============================================================================

package pa_tb_mem_pkg;
  import pa_tb_pkg::*;

  localparam int MEM_WORDS = 2 ** MEM_WORD_BITS;
  localparam longint MEM_BYTES = longint'(MEM_WORDS) * 32;

  logic [255:0] mem_eye0[MEM_WORDS];
  logic [255:0] mem_eye1[MEM_WORDS];

  // Counts since the last core reset, per eye and client
  longint mem_reads[EYES][CLIENTS];
  longint mem_beats[EYES][CLIENTS];
  longint mem_failed_reads[EYES][CLIENTS];
  longint mem_failed_beats[EYES][CLIENTS];
  longint mem_exokay_beats[EYES][CLIENTS];
  int mem_pending[EYES];
  longint mem_busy_ps[EYES];

  // Addresses of the latest tile and header reads, from which debug reads
  // pick slots
  localparam int RECENT_READS = 64;
  longint mem_recent_tiles[EYES][$];
  longint mem_recent_headers[EYES][$];

  // Largest number of reads in flight seen on each layer ID
  int mem_layer_peak[EYES][LAYERS];

  // Start address and frame of every failed mesh and layer read
  longint mem_failed_mesh[EYES][$];
  int mem_failed_mesh_frame[EYES][$];
  longint mem_failed_layer[EYES][$];
  int mem_failed_layer_frame[EYES][$];

  // The memory of an eye answers at address bits 39:32 equal to its
  // address_high, so that bases above 4 GB reach the port
  function automatic longint mem_offset(int eye, longint address);
    return address - (longint'(tb_case.eye[eye].address_high) << 32);
  endfunction

  function automatic bit mem_holds(int eye, longint address);
    longint offset = mem_offset(eye, address);
    return offset >= 0 && offset < MEM_BYTES;
  endfunction

  function automatic logic [255:0] mem_word(int eye, longint address);
    longint word = mem_offset(eye, address) >> 5;
    if (!mem_holds(eye, address)) return '0;
    return eye == 0 ? mem_eye0[word[MEM_WORD_BITS-1:0]] : mem_eye1[word[MEM_WORD_BITS-1:0]];
  endfunction

  function automatic byte unsigned mem_byte(int eye, longint address);
    logic [255:0] word = mem_word(eye, address & ~longint'(31));
    return word[8*(address&31)+:8];
  endfunction

  // Response kind that the model gives a beat: 0 none, 1 SLVERR, 2 DECERR
  function automatic int mem_injected(int eye, longint address, int frame);
    foreach (tb_case.eye[eye].errs[i]) begin
      pa_tb_err err = tb_case.eye[eye].errs[i];
      if (address >= err.lo && address < err.hi && frame >= err.first_frame &&
          frame <= err.last_frame)
        return err.decerr ? 2 : 1;
    end
    if (!mem_holds(eye, address)) return 2;
    return 0;
  endfunction

  function automatic bit mem_range_fails(int eye, longint low, longint high, int frame);
    for (longint address = low & ~longint'(31); address < high; address += 32) begin
      if (mem_injected(eye, address, frame) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // No read outstanding and no address offered for at least the given time
  function automatic bit mem_quiet(int eye, longint span_ps);
    return mem_pending[eye] == 0 && now_ps() - mem_busy_ps[eye] >= span_ps;
  endfunction

endpackage

module pa_tb_axi_mem
  import pa_tb_pkg::*;
  import pa_tb_mem_pkg::*;
#(
    parameter int EYE = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [ 39:0] araddr,
    input  logic [  5:0] arid,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic [  3:0] arqos,
    output logic         rvalid,
    input  logic         rready,
    output logic [255:0] rdata,
    output logic [  5:0] rid,
    output logic [  1:0] rresp,
    output logic         rlast
);

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } resp_e;

  class pa_tb_read;
    int id;
    longint address;
    int beats;
    int sent;
    longint ready_ps;
    int frame;
    bit failed;
    resp_e resp[16];
  endclass

  // Reads in the order of their address handshakes. Only the oldest read of
  // an ID may send beats.
  pa_tb_read pending[$];
  pa_tb_read current;
  int id_reads[AXI_IDS];

  pa_tb_rng rng;
  pa_tb_eye_cfg cfg;
  int ar_ready_pct;
  int r_idle_pct;
  int exokay_pct;
  longint stall_until_ps;

  logic reset_seen;
  logic reset_seen_prev;
  logic ar_wait;
  logic [39:0] ar_addr_q;
  logic [5:0] ar_id_q;
  logic [7:0] ar_len_q;
  logic beat_out;

  task automatic clear_counts();
    for (int client = 0; client < CLIENTS; client++) begin
      mem_reads[EYE][client] = 0;
      mem_beats[EYE][client] = 0;
      mem_failed_reads[EYE][client] = 0;
      mem_failed_beats[EYE][client] = 0;
      mem_exokay_beats[EYE][client] = 0;
    end
    mem_pending[EYE] = 0;
    mem_failed_mesh[EYE].delete();
    mem_failed_mesh_frame[EYE].delete();
    mem_failed_layer[EYE].delete();
    mem_failed_layer_frame[EYE].delete();
    mem_recent_tiles[EYE].delete();
    mem_recent_headers[EYE].delete();
  endtask

  initial begin
    string path;
    arready = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rid = '0;
    rresp = '0;
    rlast = 1'b0;
    reset_seen = 1'b0;
    reset_seen_prev = 1'b0;
    ar_wait = 1'b0;
    ar_addr_q = '0;
    ar_id_q = '0;
    ar_len_q = '0;
    beat_out = 1'b0;
    current = null;
    stall_until_ps = 0;
    foreach (id_reads[i]) id_reads[i] = 0;
    for (int layer = 0; layer < LAYERS; layer++) mem_layer_peak[EYE][layer] = 0;
    clear_counts();
    mem_busy_ps[EYE] = 0;

    wait (case_loaded);
    cfg = tb_case.eye[EYE];
    rng = new(seed * 7 + 101 + 64'(EYE));
    if (!$value$plusargs("ar_ready_pct=%d", ar_ready_pct)) ar_ready_pct = cfg.ar_ready_pct;
    if (!$value$plusargs("r_idle_pct=%d", r_idle_pct)) r_idle_pct = 0;
    if (!$value$plusargs("exokay_pct=%d", exokay_pct)) exokay_pct = cfg.exokay_pct;
    path = $sformatf("%s/mem_eye%0d.hex", case_dir, EYE);
    if (EYE == 0) $readmemh(path, mem_eye0);
    else $readmemh(path, mem_eye1);
    tb_note($sformatf(
            "eye %0d memory loaded from %s, latency %0d to %0d ns, arready %0d %%, reorder %0b, %s, EXOKAY %0d %%",
            EYE,
            path,
            cfg.latency_min_ns,
            cfg.latency_max_ns,
            ar_ready_pct,
            cfg.reorder,
            cfg.interleave ? "interleave" : "no interleave",
            exokay_pct
            ));
  end

  // ==========================================================================
  // Address decode and error injection
  // ==========================================================================

  function automatic bit in_memory(longint address);
    return mem_holds(EYE, address);
  endfunction

  function automatic resp_e beat_resp(longint address, int frame);
    case (mem_injected(EYE, address, frame))
      1: return RESP_SLVERR;
      2: return RESP_DECERR;
      default: ;
    endcase
    if (exokay_pct > 0 && rng.chance(exokay_pct)) return RESP_EXOKAY;
    return RESP_OKAY;
  endfunction

  function automatic string ar_text();
    return $sformatf("eye %0d AR id %0d addr %h len %0d", EYE, arid, araddr, arlen);
  endfunction

  // ==========================================================================
  // Manager-side protocol checks on an accepted address
  // ==========================================================================

  function automatic void check_ar();
    client_e client = client_of_id(int'(arid));
    int beats = int'(arlen) + 1;
    if (arsize != 3'b101) tb_error($sformatf("%s arsize %0d", ar_text(), arsize));
    if (arburst != 2'b01) tb_error($sformatf("%s arburst %0d", ar_text(), arburst));
    if (arlock != 1'b0 || arcache != 4'b0011 || arprot != 3'b000 || arqos != 4'b0000)
      tb_error($sformatf(
               "%s attributes lock %0b cache %h prot %h qos %h",
               ar_text(),
               arlock,
               arcache,
               arprot,
               arqos
               ));
    if (araddr[4:0] != 5'd0) tb_error($sformatf("%s not 32-byte aligned", ar_text()));
    if (arlen > 8'd15) tb_error($sformatf("%s longer than 16 beats", ar_text()));
    if (int'(araddr[11:0]) + 32 * beats > 4096)
      tb_error($sformatf("%s crosses a 4 KB boundary", ar_text()));
    if ((arid >= ID_UNUSED_FIRST && arid <= ID_UNUSED_LAST) ||
        (client == CLIENT_TILE && arid > ID_TILE_LAST))
      tb_error($sformatf("%s uses an ID that is never issued", ar_text()));
    else if (client == CLIENT_LAYER) begin
      if (id_reads[arid] >= LAYER_READS_MAX)
        tb_error($sformatf(
                 "%s makes %0d reads in flight on its layer ID, at most %0d",
                 ar_text(),
                 id_reads[arid] + 1,
                 LAYER_READS_MAX
                 ));
    end else if (id_reads[arid] > 0) begin
      tb_error($sformatf("%s reuses an outstanding ID", ar_text()));
    end
    case (client)
      CLIENT_TILE: begin
        if (beats > 8) tb_error($sformatf("%s tile read over 8 beats", ar_text()));
        if (araddr[7:0] != 8'd0) tb_error($sformatf("%s tile read not at a slot", ar_text()));
      end
      CLIENT_HEADER, CLIENT_DEBUG: begin
        if (beats != 1) tb_error($sformatf("%s must be a single beat", ar_text()));
      end
      default: ;
    endcase
  endfunction

  function automatic void accept_ar();
    pa_tb_read read = new();
    client_e client = client_of_id(int'(arid));
    longint latency_ps;
    longint now = now_ps();

    check_ar();
    read.id = int'(arid);
    read.address = longint'(araddr);
    read.beats = int'(arlen) + 1;
    read.sent = 0;
    read.failed = 1'b0;
    read.frame = disp_frame < 0 ? 0 : disp_frame;
    latency_ps = rng.range(cfg.latency_min_ns * 1000, cfg.latency_max_ns * 1000);
    read.ready_ps = now + latency_ps;
    for (int beat = 0; beat < read.beats; beat++) begin
      longint beat_address = read.address + 32 * beat;
      read.resp[beat] = beat_resp(beat_address, read.frame);
      if (!in_memory(beat_address) && read.resp[beat] == RESP_DECERR) begin
        bit injected = 1'b0;
        foreach (cfg.errs[i]) begin
          if (beat_address >= cfg.errs[i].lo && beat_address < cfg.errs[i].hi) injected = 1'b1;
        end
        if (!injected) tb_error($sformatf("%s beat %0d outside the eye memory", ar_text(), beat));
      end
    end
    id_reads[read.id]++;
    if (client == CLIENT_LAYER && read.id >= ID_LAYER_FIRST && read.id <= ID_LAYER_LAST &&
        id_reads[read.id] > mem_layer_peak[EYE][read.id-ID_LAYER_FIRST])
      mem_layer_peak[EYE][read.id-ID_LAYER_FIRST] = id_reads[read.id];
    pending.push_back(read);
    if (client == CLIENT_TILE) begin
      mem_recent_tiles[EYE].push_back(read.address);
      if (mem_recent_tiles[EYE].size() > RECENT_READS) void'(mem_recent_tiles[EYE].pop_front());
    end else if (client == CLIENT_HEADER) begin
      mem_recent_headers[EYE].push_back(read.address);
      if (mem_recent_headers[EYE].size() > RECENT_READS)
        void'(mem_recent_headers[EYE].pop_front());
    end
    mem_reads[EYE][int'(client)]++;
    mem_pending[EYE]++;

    bytes_read[frame_key(EYE, read.frame)*CLIENTS+int'(client)] += 32 * read.beats;
  endfunction

  // ==========================================================================
  // Response scheduling
  // ==========================================================================

  // A read may start once it is the oldest of its ID, so the reads of one
  // ID return in issue order while IDs reorder and interleave freely.
  function automatic pa_tb_read pick_read();
    pa_tb_read candidates[$];
    bit id_seen[AXI_IDS];
    longint now = now_ps();
    bit unstarted_taken = 1'b0;

    if (!cfg.interleave && current != null) return current;

    foreach (pending[i]) begin
      bit oldest = !id_seen[pending[i].id];
      id_seen[pending[i].id] = 1'b1;
      if (pending[i].sent > 0) begin
        candidates.push_back(pending[i]);
      end else if (cfg.reorder) begin
        if (oldest && pending[i].ready_ps <= now) candidates.push_back(pending[i]);
      end else if (!unstarted_taken) begin
        // In order: only the oldest unstarted read may begin
        unstarted_taken = 1'b1;
        if (oldest && pending[i].ready_ps <= now) candidates.push_back(pending[i]);
      end
    end
    if (candidates.size() == 0) return null;
    if (!cfg.interleave) return candidates[0];
    return candidates[rng.range(0, longint'(candidates.size())-1)];
  endfunction

  function automatic void drive_beat(pa_tb_read read);
    longint beat_address = read.address + 32 * read.sent;
    resp_e  resp = read.resp[read.sent];
    rvalid <= 1'b1;
    rid <= 6'(read.id);
    rresp <= resp;
    rlast <= read.sent == read.beats - 1;
    if (resp == RESP_SLVERR || resp == RESP_DECERR || !in_memory(beat_address))
      rdata <= {
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next(),
        rng.next()
      };
    else rdata <= mem_word(EYE, beat_address);
    current = read;
  endfunction

  // A read counts as failed from its first failed beat, and as a failed
  // read once its last beat is taken.
  function automatic void retire_beat();
    client_e client = client_of_id(current.id);
    resp_e resp = current.resp[current.sent];
    mem_beats[EYE][int'(client)]++;
    if (resp == RESP_EXOKAY) mem_exokay_beats[EYE][int'(client)]++;
    if (resp == RESP_SLVERR || resp == RESP_DECERR) begin
      mem_failed_beats[EYE][int'(client)]++;
      current.failed = 1'b1;
    end
    current.sent++;
    if (current.sent == current.beats) begin
      if (current.failed) begin
        mem_failed_reads[EYE][int'(client)]++;
        if (client == CLIENT_MESH) begin
          mem_failed_mesh[EYE].push_back(current.address);
          mem_failed_mesh_frame[EYE].push_back(current.frame);
        end else if (client == CLIENT_LAYER) begin
          mem_failed_layer[EYE].push_back(current.address);
          mem_failed_layer_frame[EYE].push_back(current.frame);
        end
      end
      id_reads[current.id]--;
      mem_pending[EYE]--;
      foreach (pending[i]) begin
        if (pending[i] == current) begin
          pending.delete(i);
          break;
        end
      end
      current = null;
    end else if (cfg.interleave) begin
      current = null;
    end
  endfunction

  function automatic void update_stall();
    foreach (cfg.stalls[i]) begin
      if (!stall_started.exists(
              EYE * 1000 + i
          ) && disp_running && disp_frame == cfg.stalls[i].frame &&
              active_line() >= cfg.stalls[i].line) begin
        stall_started[EYE*1000+i] = 1'b1;
        stall_until_ps = now_ps() + cfg.stalls[i].length * 1000;
        tb_note($sformatf("eye %0d memory stall of %0d ns starts", EYE, cfg.stalls[i].length));
      end
    end
  endfunction

  // ==========================================================================
  // Clocked behaviour
  // ==========================================================================

  always @(posedge clk) begin
    if (case_loaded) begin
      // Manager outputs of the clock that just ended
      if (!reset_seen) begin
        if (!rst_n && arvalid) tb_error($sformatf("eye %0d arvalid high during core reset", EYE));
        if (!rst_n && rready) tb_error($sformatf("eye %0d rready high during core reset", EYE));
      end else begin
        if (!rready && reset_seen_prev && rst_n)
          tb_error($sformatf("eye %0d rready low out of reset", EYE));
        if (ar_wait && (!arvalid || araddr != ar_addr_q || arid != ar_id_q || arlen != ar_len_q))
          tb_error($sformatf("eye %0d AR changed or dropped before arready", EYE));
        if (arvalid && arready) accept_ar();
        if (beat_out && rready) begin
          retire_beat();
          beat_out = 1'b0;
        end
        if (arvalid || pending.size() > 0) mem_busy_ps[EYE] = now_ps();
      end
      ar_wait   <= reset_seen && arvalid && !arready;
      ar_addr_q <= araddr;
      ar_id_q   <= arid;
      ar_len_q  <= arlen;

      if (!rst_n) begin
        if (pending.size() > 0)
          tb_note($sformatf("eye %0d core reset abandons %0d reads", EYE, pending.size()));
        pending.delete();
        current  = null;
        beat_out = 1'b0;
        foreach (id_reads[i]) id_reads[i] = 0;
        stall_until_ps = 0;
        clear_counts();
        mem_busy_ps[EYE] = now_ps();
        arready <= 1'b0;
        rvalid  <= 1'b0;
        rlast   <= 1'b0;
      end else begin
        update_stall();
        if (now_ps() < stall_until_ps) begin
          arready <= 1'b0;
          if (!beat_out) rvalid <= 1'b0;
        end else begin
          arready <= rng.chance(ar_ready_pct);
          if (!beat_out) begin
            automatic pa_tb_read read = null;
            if (r_idle_pct == 0 || !rng.chance(r_idle_pct)) read = pick_read();
            if (read != null) begin
              drive_beat(read);
              beat_out = 1'b1;
            end else begin
              rvalid <= 1'b0;
              rlast  <= 1'b0;
            end
          end
        end
      end
    end
    reset_seen_prev = reset_seen;
    reset_seen = rst_n;
  end

  final begin
    if (case_loaded) begin
      $display("eye %0d reads in flight per layer ID, most seen: %0d %0d %0d", EYE,
               mem_layer_peak[EYE][0], mem_layer_peak[EYE][1], mem_layer_peak[EYE][2]);
      if (exokay_pct > 0)
        $display("eye %0d EXOKAY beats: tile %0d, header %0d, mesh %0d, layer %0d, debug %0d", EYE,
                 mem_exokay_beats[EYE][CLIENT_TILE], mem_exokay_beats[EYE][CLIENT_HEADER],
                 mem_exokay_beats[EYE][CLIENT_MESH], mem_exokay_beats[EYE][CLIENT_LAYER],
                 mem_exokay_beats[EYE][CLIENT_DEBUG]);
    end
  end

endmodule
