// Write side of the memory model for the M port.

module tb_hbm_wr #(
    parameter int ADDR_W = 48,
    parameter int ID_W   = 3,
    parameter int DATA_W = 256,
    parameter int STREAM = 3
) (
    input  logic                clk,
    input  logic                eng_rst_n,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [    ID_W-1:0] awid,
    input  logic [         7:0] awlen,
    input  logic                wvalid,
    output logic                wready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    output logic                bvalid,
    input  logic                bready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp
);
  import tb_pkg::*;

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int MAX_PENDING = 16;
  localparam int MAX_W_BEATS = 64;  // W beats taken ahead of their AW
  localparam int STALE_HOLD = 64;  // cycles into the quiet interval for held responses

  typedef struct {
    longint unsigned addr;
    int unsigned id;
    int unsigned len;
  } write_t;

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    longint unsigned due;
    logic [1:0] resp;
    bit completion;
    int unsigned epoch;
    longint unsigned serial;
    longint unsigned bytes;
    int unsigned latency;  // write-response latency, counted once its beats are applied
    longint unsigned since;  // cycle its last W beat was taken
    bit held;  // its beats wait for a mix range's read
  } response_t;

  write_t writes[$];  // accepted AWs without their data
  logic [DATA_W-1:0] w_data[$];  // accepted W beats without their AW
  logic [DATA_W/8-1:0] w_strb[$];
  bit w_last[$];
  int unsigned w_bursts = 0;  // W bursts complete up to WLAST in the queue
  response_t responses[$];
  longint unsigned next_serial = 0;
  longint unsigned held_serial[$];  // beats of held bursts, by response serial
  longint unsigned held_addr[$];
  logic [DATA_W-1:0] held_data[$];
  logic [DATA_W/8-1:0] held_strb[$];
  int current = -1;  // response on the bus
  bit started = 1'b0;
  int unsigned live_edges = 0;  // rising edges with the engine's reset released

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = 2'b00;
  end

  always @(posedge clk) begin
    write_t write;
    response_t response;
    int chosen;
    int candidates[$];
    bit [63:0] ids_seen;
    int unsigned beats;
    bit last;
    logic [MEM_BEAT_W-1:0] entry;
    longint unsigned beat_addr;

    if (!started) begin
      if (settings_done) begin
        stream_init(STREAM);
        started = 1'b1;
      end
    end else begin

      // B HANDSHAKE
      if (bvalid && bready) begin
        if (responses[current].completion) begin
          last_cmpl_cycle = longint'(cycle);
          if (last_entry_error && cycle - last_entry_cycle > recovery_cycles) begin
            recovery_cycles = cycle - last_entry_cycle;
          end
          last_entry_cycle = longint'(cycle);
          entry = mem_read(responses[current].addr);
          last_entry_error = entry[16];
        end
        if (responses[current].epoch != reset_epoch) begin
          stale_responses++;
          port_stale[STREAM]++;
        end
        if (live_edges == 2) first_cycle_responses[STREAM]++;
        responses.delete(current);
        current = -1;
      end
      live_edges = eng_rst_n ? live_edges + 1 : 0;

      // AW HANDSHAKE
      if (awvalid && awready) begin
        write.addr = longint'(awaddr);
        write.id   = int'(awid);
        write.len  = int'(awlen);
        writes.push_back(write);
        if (in_cring(write.addr)) cmpl_aws++;
      end

      // W HANDSHAKE
      // W beats may come before their AW, and the model takes them either way.
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_last.push_back(wlast);
        if (wlast) w_bursts++;
      end

      // BURST COMPLETION
      while (writes.size() > 0 && w_bursts > 0) begin
        beats = 0;
        write = writes.pop_front();
        response.id = write.id;
        response.addr = write.addr;
        response.latency = draw_range(STREAM, write_lat_min, write_lat_max);
        response.due = cycle + response.latency;
        response.resp = lookup_resp(write.addr, longint'(write.len + 1) * BEAT_BYTES, 1'b1);
        response.completion = in_cring(write.addr);
        response.epoch = reset_epoch;
        response.serial = next_serial++;
        response.bytes = longint'(write.len + 1) * BEAT_BYTES;
        response.since = cycle;
        response.held = response.resp == 2'b00 &&
            mix_holds_write(write.addr, response.bytes, cycle);
        if (response.held) response.due = '1;
        if (response.completion) job_done(w_data[0][CMPL_DINDEX_LSB+:16]);
        forever begin
          last = w_last.pop_front();
          beat_addr = write.addr + longint'(beats) * BEAT_BYTES;
          if (response.held) begin
            held_serial.push_back(response.serial);
            held_addr.push_back(beat_addr);
            held_data.push_back(w_data.pop_front());
            held_strb.push_back(w_strb.pop_front());
          end else if (response.resp == 2'b00) begin
            mem_write(beat_addr, w_data.pop_front(), w_strb.pop_front());
            mix_note_write(beat_addr, BEAT_BYTES);
          end else begin
            void'(w_data.pop_front());
            void'(w_strb.pop_front());
          end
          beats++;
          if (last) break;
        end
        w_bursts--;
        if (beats != write.len + 1) begin
          $error("hbm: write burst at %h has %0d beats, AWLEN %0d", write.addr, beats, write.len);
        end
        responses.push_back(response);
      end

      // HELD BURSTS
      // A burst held for a mix range is applied whole once the range lets it go, and its
      // response latency counts from then.
      foreach (responses[i]) begin
        if (!responses[i].held || mix_holds_write(
                responses[i].addr, responses[i].bytes, responses[i].since
            )) begin
          continue;
        end
        for (int b = 0; b < held_serial.size(); b++) begin
          if (held_serial[b] != responses[i].serial) continue;
          mem_write(held_addr[b], held_data[b], held_strb[b]);
          mix_note_write(held_addr[b], BEAT_BYTES);
          held_serial.delete(b);
          held_addr.delete(b);
          held_data.delete(b);
          held_strb.delete(b);
          b--;
        end
        $display("hbm: write burst at %h applied in cycle %0d, %0d cycles after its last W beat",
                 responses[i].addr, cycle, cycle - responses[i].since);
        responses[i].held = 1'b0;
        responses[i].due  = cycle + responses[i].latency;
      end

      // ENGINE RESET
      // A burst cut by the engine's reset can never be finished, so the interconnect
      // model drops it rather than pair its AW with the next burst's data.
      if (!eng_rst_n && (writes.size() > 0 || w_data.size() > 0)) begin
        $display("hbm: %0d AWs and %0d W beats cut by engine reset are dropped", writes.size(),
                 w_data.size());
        writes.delete();
        w_data.delete();
        w_strb.delete();
        w_last.delete();
        w_bursts = 0;
      end
      if (!eng_rst_n && !reset_beats) begin
        foreach (responses[i]) begin
          if (responses[i].due < cycle + STALE_HOLD) responses[i].due = cycle + STALE_HOLD;
        end
      end

      awready <= eng_rst_n && (writes.size() < MAX_PENDING) && !draw_pct(STREAM, bp_pct);
      wready  <= eng_rst_n && (w_data.size() < MAX_W_BEATS) && !draw_pct(STREAM, bp_pct);

      // B DRIVE
      if (!(bvalid && !bready)) begin
        candidates.delete();
        ids_seen = '0;
        for (int i = 0; i < responses.size(); i++) begin
          if (!ids_seen[responses[i].id] && responses[i].due <= cycle && (reorder || i == 0)) begin
            candidates.push_back(i);
          end
          ids_seen[responses[i].id] = 1'b1;
        end
        chosen = -1;
        if (candidates.size() > 0 && !draw_pct(STREAM, bp_pct)) begin
          chosen = reorder ? candidates[draw(STREAM)%candidates.size()] : candidates[0];
        end
        if (chosen >= 0) begin
          bvalid <= 1'b1;
          bid <= ID_W'(responses[chosen].id);
          bresp <= responses[chosen].resp;
          current = chosen;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
