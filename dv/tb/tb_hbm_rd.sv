// Read side of the memory model for one AXI4 manager port.

module tb_hbm_rd #(
    parameter int ADDR_W = 48,
    parameter int ID_W = 5,
    parameter int DATA_W = 1024,
    parameter int PORT = 0,  // 0 K, 1 V, 2 M
    parameter int SCALE_ID = -1  // M-port ID of per-token and block-scale reads
) (
    input  logic              clk,
    input  logic              eng_rst_n,
    input  logic              arvalid,
    output logic              arready,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [  ID_W-1:0] arid,
    input  logic [       7:0] arlen,
    output logic              rvalid,
    input  logic              rready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);
  import tb_pkg::*;

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int WORDS = DATA_W / MEM_BEAT_W;
  localparam int MAX_PENDING = 64;
  localparam int PORT_K = 0;
  localparam int PORT_V = 1;
  localparam int PORT_M = 2;
  localparam int STALE_HOLD = 64;  // cycles into the quiet interval for held responses

  typedef struct {
    longint unsigned addr;
    int unsigned id;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    longint unsigned serial;
    int unsigned epoch;
    bit held;  // touches the held range
    int mix;  // mix range whose Nth burst it is, or -1
  } burst_t;

  burst_t pending[$];
  longint unsigned next_serial = 0;
  longint current_serial = -1;  // burst of the beat on the bus
  bit started = 1'b0;
  int last_id = -1;  // ID of the last beat taken
  longint ar_since = -1;  // cycle ARVALID rose for the address on the bus
  int unsigned live_edges = 0;  // rising edges with the engine's reset released

  initial begin
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = 2'b00;
    rlast = 1'b0;
  end

  function automatic bit beat_ok(longint unsigned addr, longint unsigned serial);
    return lookup_resp(addr, BEAT_BYTES, 1'b0, PORT, serial) == 2'b00;
  endfunction

  function automatic int find_serial(longint serial);
    for (int i = 0; i < pending.size(); i++) begin
      if (longint'(pending[i].serial) == serial) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int index;
    int chosen;
    int candidates[$];
    bit [63:0] ids_seen;
    burst_t burst;
    logic [DATA_W-1:0] data;
    longint unsigned beat_addr;
    logic [1:0] resp;
    string reason;
    int unsigned open;
    int unsigned fewest;
    int others[$];
    bit gap;
    bit stick;

    if (!started) begin
      if (settings_done) begin
        stream_init(PORT);
        started = 1'b1;
      end
    end else begin

      // R HANDSHAKE
      if (rvalid && rready) begin
        index = find_serial(current_serial);
        if (index < 0) begin
          $error("hbm port %0d: beat of an unknown burst", PORT);
        end else begin
          if (pending[index].epoch != reset_epoch) begin
            stale_responses++;
            port_stale[PORT]++;
            if (pending[index].held) held_stale++;
          end
          if (live_edges == 2) first_cycle_responses[PORT]++;
          // an error on the first or last beat alone, its neighbour answered OKAY
          burst = pending[index];
          beat_addr = burst.addr + longint'(burst.beat) * BEAT_BYTES;
          if (rresp != 2'b00 && burst.len > 0) begin
            if (burst.beat == 0 && beat_ok(beat_addr + BEAT_BYTES, burst.serial)) begin
              first_beat_errors[PORT]++;
            end
            if (burst.beat == burst.len && beat_ok(beat_addr - BEAT_BYTES, burst.serial)) begin
              last_beat_errors[PORT]++;
            end
          end
          if (rresp != 2'b00 && burst.epoch == reset_epoch) begin
            note_read_error(PORT, beat_addr, BEAT_BYTES, longint'(burst.serial));
          end
          if (last_id >= 0 && int'(rid) != last_id) id_switches[PORT]++;
          last_id = int'(rid);
          pending[index].beat++;
          if (pending[index].beat > pending[index].len) begin
            pending.delete(index);
            current_serial = -1;
          end
        end
        if (PORT == PORT_K || PORT == PORT_V) begin
          if (first_kv_cycle < 0) first_kv_cycle = longint'(cycle);
          if (PORT == PORT_K) k_beats++;
          else v_beats++;
        end
      end
      if (rvalid && !rready) begin
        if (PORT == PORT_K) k_rready_low++;
        if (PORT == PORT_V) v_rready_low++;
        if (eng_rst_n) begin
          open = 0;
          foreach (pending[i]) if (pending[i].beat > 0) open++;
          if (open > stall_open[PORT]) stall_open[PORT] = open;
        end
      end
      rd_stalled[PORT] = eng_rst_n && rvalid && !rready;
      live_edges = eng_rst_n ? live_edges + 1 : 0;

      // AR HANDSHAKE
      if (!arvalid) ar_since = -1;
      else if (ar_since < 0) ar_since = longint'(cycle);
      if (arvalid && !arready) note_ar_stall(PORT);
      if (arvalid && arready) begin
        burst.addr = longint'(araddr);
        burst.id   = int'(arid);
        burst.len  = int'(arlen);
        burst.beat = 0;
        burst.due  = cycle + burst_latency(PORT, burst.addr, BEAT_BYTES * (burst.len + 1));
        burst.held = burst.addr <= hold_hi &&
            burst.addr + longint'(burst.len + 1) * BEAT_BYTES > hold_lo;
        if (burst.held) burst.due = cycle + hold_cycles;
        burst.serial = next_serial++;
        burst.epoch  = reset_epoch;
        burst.mix    = count_mix_burst(burst.addr, longint'(burst.len + 1) * BEAT_BYTES);
        pending.push_back(burst);
        count_read_burst(PORT, burst.serial, burst.addr, longint'(burst.len + 1) * BEAT_BYTES);
        if (PORT == PORT_M) note_table_burst(longint'(burst.serial), burst.addr, burst.len + 1);
        check_late_read(PORT, burst.addr, burst.len + 1, BEAT_BYTES, ar_since);
        ar_since = -1;
        if (PORT == PORT_K || PORT == PORT_V) begin
          for (int i = 0; i <= burst.len; i++) begin
            beat_addr = burst.addr + longint'(i) * BEAT_BYTES;
            reason = charge_read(PORT == PORT_V, beat_addr);
            if (reason != "") begin
              if (double_reads == 0) begin
                first_double_read =
                    $sformatf("%s beat %h %s", PORT == PORT_V ? "V" : "K", beat_addr, reason);
                $error("hbm: %s", first_double_read);
              end
              double_reads++;
            end
          end
        end
        if (PORT == PORT_M && int'(arid) == SCALE_ID) begin
          for (int i = 0; i <= burst.len; i++) begin
            beat_addr = burst.addr + longint'(i) * BEAT_BYTES;
            reason = charge_scale_read(beat_addr);
            if (reason != "") begin
              if (double_reads == 0) begin
                first_double_read = $sformatf("scale beat %h %s", beat_addr, reason);
                $error("hbm: %s", first_double_read);
              end
              double_reads++;
            end
          end
        end
        if (PORT == PORT_K) k_bursts++;
        if (PORT == PORT_V) v_bursts++;
      end
      arready <= (pending.size() < MAX_PENDING) && !draw_pct(PORT, bp_pct);

      // ENGINE RESET
      // Responses due during the engine's reset are held to just after it, so that
      // they reach the engine in its quiet interval.
      if (!eng_rst_n && !reset_beats) begin
        foreach (pending[i]) begin
          if (pending[i].due < cycle + STALE_HOLD) pending[i].due = cycle + STALE_HOLD;
        end
      end

      // R DRIVE
      // A beat on the bus stays until taken. Otherwise the next beat comes from the
      // oldest due burst of any ID, in any order across IDs when reordering is on.
      if (!(rvalid && !rready)) begin
        candidates.delete();
        ids_seen = '0;
        for (int i = 0; i < pending.size(); i++) begin
          beat_addr = pending[i].addr + longint'(pending[i].beat) * BEAT_BYTES;
          if (!ids_seen[pending[i].id] && pending[i].due <= cycle && (reorder || i == 0) &&
              !mix_holds_beat(
                  pending[i].mix, beat_addr, BEAT_BYTES
              )) begin
            candidates.push_back(i);
          end
          ids_seen[pending[i].id] = 1'b1;
        end

        // With rd_switch the due bursts with the fewest beats sent go first, so that every
        // due burst is open before any gets its second beat, and the burst of the last
        // beat steps aside for any other.
        if (rd_switch && reorder && candidates.size() > 0) begin
          fewest = pending[candidates[0]].beat;
          foreach (candidates[i]) begin
            if (pending[candidates[i]].beat < fewest) fewest = pending[candidates[i]].beat;
          end
          candidates = candidates.find(c) with (pending[c].beat == fewest);
          others = candidates.find(c) with (int'(pending[c].id) != last_id);
          if (others.size() > 0) candidates = others;
        end

        gap = PORT != PORT_M && rd_gap > 0 && (cycle / rd_gap) % 2 == 1;
        chosen = -1;
        if (candidates.size() > 0 && !gap && !draw_pct(PORT, bp_pct)) begin
          index = find_serial(current_serial);
          stick = index >= 0 && (index inside {candidates});
          if (rd_switch && reorder) begin
            chosen = candidates[draw(PORT)%candidates.size()];
          end else if (stick && (!reorder || draw_pct(PORT, 50))) begin
            chosen = index;
          end else if (!reorder) begin
            chosen = candidates[0];
          end else begin
            chosen = candidates[draw(PORT)%candidates.size()];
          end
        end

        if (chosen >= 0) begin
          burst = pending[chosen];
          beat_addr = burst.addr + longint'(burst.beat) * BEAT_BYTES;
          for (int w = 0; w < WORDS; w++) begin
            data[w*MEM_BEAT_W+:MEM_BEAT_W] = mem_read(beat_addr + longint'(w) * MEM_BEAT_BYTES);
          end
          resp = lookup_resp(beat_addr, BEAT_BYTES, 1'b0, PORT, burst.serial);
          if (resp != 2'b00) data = '0;
          mix_note_beat(burst.mix, beat_addr, BEAT_BYTES, burst.beat == burst.len);
          rvalid <= 1'b1;
          rid <= ID_W'(burst.id);
          rdata <= data;
          rresp <= resp;
          rlast <= (burst.beat == burst.len);
          current_serial = longint'(burst.serial);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

endmodule
