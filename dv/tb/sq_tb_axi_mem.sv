// AXI4 read-only memory with random latency and out-of-order responses across IDs
module sq_tb_axi_mem
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter int unsigned DataBits = 256,
    parameter type axi_r_t = sq_axi_r_large_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic axi_ar_valid_i,
    input sq_axi_ar_t axi_ar_i,
    output logic axi_ar_ready_o,
    output logic axi_r_valid_o,
    output axi_r_t axi_r_o,
    input logic axi_r_ready_i,

    output longint unsigned reads_o,
    output longint unsigned errors_o
);

  localparam int unsigned BeatBytes = DataBits / 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned Beats = LineBytes / BeatBytes;
  localparam int unsigned Ids = 1 << AxiIdBits;

  typedef struct {
    sq_axi_ar_t ar;
    longint unsigned ready_cycle;
    int unsigned beat;
    bit error;
  } burst_t;

  burst_t bursts[Ids][$];
  sq_tb_rng rng;
  longint unsigned cycle;
  int current_id;
  logic ar_stall_q;
  sq_axi_ar_t ar_held_q;

  function automatic axi_r_t make_beat(int id);
    axi_r_t beat;
    burst_t burst;
    longint unsigned line_base;
    longint unsigned beat_addr;
    burst = bursts[id][0];
    line_base = burst.ar.addr & ~longint'(LineBytes - 1);
    if (burst.ar.burst == AxiBurstWrap) begin
      beat_addr = line_base + ((burst.ar.addr + burst.beat * BeatBytes) % LineBytes);
    end else begin
      beat_addr = burst.ar.addr + burst.beat * BeatBytes;
    end
    beat = '0;
    beat.id = AxiIdBits'(id);
    for (int unsigned i = 0; i < BeatBytes / 8; i++) begin
      beat.data[64*i+:64] = memory.read64(beat_addr + 8 * i);
    end
    beat.resp = burst.error ? 2'b10 : AxiRespOkay;
    beat.last = (burst.beat == Beats - 1);
    return beat;
  endfunction

  // Pick a burst whose latency has passed; stay on it unless interleaving is allowed
  function automatic int pick_id();
    int candidates[$];
    if (current_id >= 0 && (knobs.axi_interleave == 0 || rng.chance(600))) return current_id;
    for (int id = 0; id < Ids; id++) begin
      if (bursts[id].size() > 0 && bursts[id][0].ready_cycle <= cycle) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tb_setup();
      if (rng == null) rng = new(64'h0a11 + 64'(knobs.seed));
      for (int id = 0; id < Ids; id++) bursts[id].delete();
      axi_ar_ready_o <= 1'b0;
      axi_r_valid_o <= 1'b0;
      axi_r_o <= '0;
      current_id = -1;
      ar_stall_q <= 1'b0;
      reads_o <= 0;
      errors_o <= 0;
    end else begin
      cycle++;

      // Address channel
      if (ar_stall_q && !(axi_ar_valid_i && axi_ar_i == ar_held_q)) begin
        sq_tb_error("AXI AR changed or dropped while valid and not ready");
      end
      if (axi_ar_valid_i && axi_ar_ready_o) begin
        burst_t burst;
        longint unsigned line;
        burst.ar = axi_ar_i;
        burst.beat = 0;
        burst.ready_cycle = cycle + rng.range(1, knobs.axi_lat_max);
        line = axi_ar_i.addr >> 6;
        burst.error = pagemap.axi_error.exists(line);
        if (axi_ar_i.len != 8'(Beats - 1)) sq_tb_error($sformatf("AXI AR len %0d", axi_ar_i.len));
        if (axi_ar_i.size != 3'($clog2(BeatBytes)))
          sq_tb_error($sformatf("AXI AR size %0d", axi_ar_i.size));
        if (axi_ar_i.burst != AxiBurstIncr)
          sq_tb_error($sformatf("AXI AR burst %0d is not INCR", axi_ar_i.burst));
        if (axi_ar_i.addr[5:0] != 0)
          sq_tb_error($sformatf("AXI AR address %h not at a line base", axi_ar_i.addr));
        if (!pagemap.was_granted(axi_ar_i.addr)) begin
          sq_tb_error($sformatf("AXI read of %h, a page no walker answer permitted", axi_ar_i.addr
                      ));
        end
        bursts[axi_ar_i.id].push_back(burst);
        reads_o <= reads_o + 1;
        if (burst.error) errors_o <= errors_o + 1;
      end
      ar_stall_q <= axi_ar_valid_i && !axi_ar_ready_o;
      ar_held_q <= axi_ar_i;
      axi_ar_ready_o <= rng.range(0, 99) < knobs.axi_ready_pct;

      // Data channel
      if (axi_r_valid_o && axi_r_ready_i) begin
        automatic int id = int'(axi_r_o.id);
        bursts[id][0].beat++;
        if (bursts[id][0].beat == Beats) begin
          void'(bursts[id].pop_front());
          current_id = -1;
        end
      end
      if (!axi_r_valid_o || axi_r_ready_i) begin
        automatic int id = pick_id();
        if (id >= 0 && bursts[id].size() > 0 && bursts[id][0].ready_cycle <= cycle && rng.range(
                0, 99
            ) < 85) begin
          axi_r_valid_o <= 1'b1;
          axi_r_o <= make_beat(id);
          current_id = id;
        end else begin
          axi_r_valid_o <= 1'b0;
          if (id >= 0 && knobs.axi_interleave != 0) current_id = -1;
        end
      end
    end
  end

  // Nothing offered or taken in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (axi_ar_valid_i || axi_r_ready_i)) begin
      sq_tb_error("AXI AR valid or R ready during reset");
    end
  end

endmodule
