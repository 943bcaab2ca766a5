// Proof harness of the instruction-cache MSHRs and AXI read master.
// The harness plays the cache and an AXI slave that answers every burst with the right number of
// beats, in any interleaving of IDs. It keeps its own copy of every MSHR (busy, sent, discarded,
// line, set, way, beats) from the allocation and bus handshakes, and checks the lookups, the
// address channel, every beat and every refill end against it.
module sq_formal_mshr
  import sq_pkg::*;
  import sq_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [MshrFreeLineBits-1:0] lookup_line_i,
    input logic [                 1:0] lookup_set_i,
    input logic [MshrFreeLineBits-1:0] probe_line_i,
    input logic [                 1:0] probe_set_i,
    input logic                        alloc_i,
    input logic                        alloc_prefetch_i,
    input logic [                 1:0] alloc_way_i,
    input logic                        merge_i,
    input logic                        discard_i,
    input logic                        hold_i,
    input logic                        redirect_i,
    input logic                        ar_ready_i,
    input logic                        r_valid_i,
    input logic [       AxiIdBits-1:0] r_id_i,
    input logic [                 7:0] r_data_i,
    input logic [                 1:0] r_resp_i,

    output logic       match_o,
    output logic       free_o,
    output logic       free_two_o,
    output logic [1:0] free_id_o,
    output logic       probe_match_o,
    output logic [3:0] reserved_ways_o,
    output logic [3:0] outstanding_o
);

  localparam int unsigned Mshrs = MshrCfg.MshrCount;
  localparam int unsigned Beats = MshrCfg.IcacheLineBytes * 8 / MshrCfg.AxiDataBits;
  localparam int unsigned LineOffsetBits = $clog2(MshrCfg.IcacheLineBytes);
  localparam int unsigned WaitBits = 4;

  // The bus takes an address at least every other cycle and demand misses go first, so a demand
  // MSHR waits behind at most every other MSHR for two cycles each. The address channel picks the
  // lowest unsent index, not the oldest, so the bound holds only for a demand that no newer demand
  // miss was allocated behind. Prefetches have no bound, because demand misses may pass them.
  localparam int unsigned ArBound = 2 * Mshrs;

  typedef logic [MshrLineBits-1:0] line_t;

  // Unit at the proof size
  line_t lookup_line;
  line_t probe_line;
  line_t alloc_line;
  logic [1:0] alloc_set;
  logic [1:0] match_id;
  logic beat_valid;
  logic beat_write;
  logic beat_index;
  line_t beat_line;
  logic [1:0] beat_set;
  logic [1:0] beat_way;
  logic [MshrDataBits-1:0] beat_data;
  logic done_valid;
  logic [1:0] done_id;
  logic done_install;
  logic done_error;
  logic done_prefetch;
  logic ar_valid;
  logic [AxiIdBits-1:0] ar_id;
  logic [AxiAddrBits-1:0] ar_addr;
  logic [7:0] ar_len;
  logic r_last;
  logic r_ready;

  assign lookup_line = line_t'(lookup_line_i);
  assign probe_line  = line_t'(probe_line_i);
  assign alloc_line  = alloc_prefetch_i ? probe_line : lookup_line;
  assign alloc_set   = alloc_prefetch_i ? probe_set_i : lookup_set_i;

  sq_formal_mshr_dut u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_line_i   (lookup_line),
      .lookup_set_i    (lookup_set_i),
      .match_o         (match_o),
      .match_id_o      (match_id),
      .free_o          (free_o),
      .free_two_o      (free_two_o),
      .free_id_o       (free_id_o),
      .probe_line_i    (probe_line),
      .probe_set_i     (probe_set_i),
      .probe_match_o   (probe_match_o),
      .alloc_i         (alloc_i),
      .alloc_prefetch_i(alloc_prefetch_i),
      .alloc_line_i    (alloc_line),
      .alloc_set_i     (alloc_set),
      .alloc_way_i     (alloc_way_i),
      .reserved_ways_o (reserved_ways_o),
      .merge_i         (merge_i),
      .discard_i       (discard_i),
      .hold_i          (hold_i),
      .redirect_i      (redirect_i),
      .beat_valid_o    (beat_valid),
      .beat_write_o    (beat_write),
      .beat_index_o    (beat_index),
      .beat_line_o     (beat_line),
      .beat_set_o      (beat_set),
      .beat_way_o      (beat_way),
      .beat_data_o     (beat_data),
      .done_valid_o    (done_valid),
      .done_id_o       (done_id),
      .done_install_o  (done_install),
      .done_error_o    (done_error),
      .done_prefetch_o (done_prefetch),
      .ar_valid_o      (ar_valid),
      .ar_id_o         (ar_id),
      .ar_addr_o       (ar_addr),
      .ar_len_o        (ar_len),
      .ar_ready_i      (ar_ready_i),
      .r_valid_i       (r_valid_i),
      .r_id_i          (r_id_i),
      .r_data_i        (MshrDataBits'(r_data_i)),
      .r_resp_i        (r_resp_i),
      .r_last_i        (r_last),
      .r_ready_o       (r_ready)
  );

  // Copy of the MSHRs
  logic [Mshrs-1:0] busy_q;
  logic [Mshrs-1:0] sent_q;
  logic [Mshrs-1:0] discarded_q;
  logic [Mshrs-1:0] prefetch_q;
  logic [Mshrs-1:0] error_q;
  logic [Mshrs-1:0] beat_q;
  logic [Mshrs-1:0][WaitBits-1:0] wait_q;
  logic [Mshrs-1:0] passed_q;
  line_t [Mshrs-1:0] line_q;
  logic [Mshrs-1:0][1:0] set_q;
  logic [Mshrs-1:0][1:0] way_q;
  logic ar_held_q;
  logic [AxiIdBits-1:0] ar_id_q;
  logic [AxiAddrBits-1:0] ar_addr_q;
  logic ar_ready_q;

  logic ar_fire;
  logic r_fire;
  logic [Mshrs-1:0] live;
  logic [Mshrs-1:0] lookup_hits;
  logic [Mshrs-1:0] probe_hits;
  logic [3:0] reserved;
  logic [2:0] free_count;
  logic [1:0] merge_id;
  logic unsent_demand;

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire = r_valid_i && r_ready;
  assign r_last = beat_q[r_id_i] == 1'(Beats - 1);
  assign live = busy_q & ~discarded_q;
  assign outstanding_o = busy_q & sent_q;

  always_comb begin
    reserved = '0;
    free_count = '0;
    merge_id = '0;
    unsent_demand = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      lookup_hits[m] = live[m] && line_q[m] == lookup_line && set_q[m] == lookup_set_i;
      probe_hits[m]  = live[m] && line_q[m] == probe_line && set_q[m] == probe_set_i;
      if (live[m] && set_q[m] == alloc_set) reserved[way_q[m]] = 1'b1;
      free_count = free_count + 3'(!busy_q[m]);
      if (lookup_hits[m]) merge_id = 2'(m);
      if (busy_q[m] && !sent_q[m] && !prefetch_q[m]) unsent_demand = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      sent_q <= '0;
      discarded_q <= '0;
      prefetch_q <= '0;
      error_q <= '0;
      beat_q <= '0;
      wait_q <= '0;
      passed_q <= '0;
      ar_held_q <= 1'b0;
      ar_id_q <= '0;
      ar_addr_q <= '0;
      ar_ready_q <= 1'b1;
    end else begin
      ar_held_q <= ar_valid && !ar_ready_i;
      ar_id_q <= ar_id;
      ar_addr_q <= ar_addr;
      ar_ready_q <= ar_ready_i;
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (busy_q[m] && !sent_q[m] && wait_q[m] != '1) wait_q[m] <= wait_q[m] + 1'b1;
        if (alloc_i && !alloc_prefetch_i && busy_q[m] && !sent_q[m]) passed_q[m] <= 1'b1;
      end
      if (ar_fire) sent_q[ar_id] <= 1'b1;
      if (r_fire) begin
        beat_q[r_id_i] <= beat_q[r_id_i] + 1'b1;
        if (r_resp_i != AxiRespOkay) error_q[r_id_i] <= 1'b1;
        if (r_last) busy_q[r_id_i] <= 1'b0;
      end
      if (discard_i) discarded_q <= discarded_q | busy_q;
      if (merge_i) begin
        prefetch_q[merge_id] <= 1'b0;
        wait_q[merge_id] <= '0;
        passed_q[merge_id] <= 1'b0;
      end
      if (alloc_i) begin
        busy_q[free_id_o] <= 1'b1;
        sent_q[free_id_o] <= 1'b0;
        discarded_q[free_id_o] <= 1'b0;
        prefetch_q[free_id_o] <= alloc_prefetch_i;
        error_q[free_id_o] <= 1'b0;
        beat_q[free_id_o] <= 1'b0;
        wait_q[free_id_o] <= '0;
        passed_q[free_id_o] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_id_o] <= alloc_line;
      set_q[free_id_o]  <= alloc_set;
      way_q[free_id_o]  <= alloc_way_i;
    end
  end

  // Environment
`ifdef FORMAL
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk_i) formal_start_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !formal_start_q);
  end
`endif

  // The cache allocates for a miss that no live MSHR holds, a prefetch only with two MSHRs free,
  // never during fence.i, and into a way that no live refill of the set will write
  m_alloc_legal :
  assume property (@(posedge clk_i) !rst_ni || !alloc_i || free_o && !discard_i &&
      !reserved_ways_o[alloc_way_i] &&
      (alloc_prefetch_i ? free_two_o && !probe_match_o : !match_o && !merge_i));

  m_merge_legal :
  assume property (@(posedge clk_i) !rst_ni || !merge_i || match_o);

  // The slave answers only bursts that are outstanding, and takes an address at least every
  // other cycle
  m_r_outstanding :
  assume property (@(posedge clk_i) !rst_ni || !r_valid_i || busy_q[r_id_i] && sent_q[r_id_i]);

  m_ar_ready_often :
  assume property (@(posedge clk_i) !rst_ni || ar_ready_i || ar_ready_q);

  // Checks
  logic free_bad;
  logic match_bad;
  logic duplicate_line;
  logic [Mshrs-1:0] wait_over;

  always_comb begin
    free_bad = free_o != (busy_q != '1) || (free_o && busy_q[free_id_o]) ||
        free_two_o != (free_count >= 3'd2);
    match_bad = match_o != (lookup_hits != '0) || (match_o && !lookup_hits[match_id]);
    duplicate_line = 1'b0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      wait_over[m] = busy_q[m] && !sent_q[m] && !prefetch_q[m] && !passed_q[m] &&
          wait_q[m] > WaitBits'(ArBound);
      for (int unsigned other = 0; other < m; other++) begin
        if (live[m] && live[other] && line_q[m] == line_q[other] && set_q[m] == set_q[other]) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  // Proof properties
  a_mshr_free :
  assert property (@(posedge clk_i) !rst_ni || !free_bad);

  a_mshr_match :
  assert property (@(posedge clk_i) !rst_ni || !match_bad);

  a_mshr_discarded_no_match :
  assert property (@(posedge clk_i) !rst_ni || !(match_o && discarded_q[match_id]) &&
      !(probe_match_o && (probe_hits == '0)));

  a_mshr_one_per_line :
  assert property (@(posedge clk_i) !rst_ni || !duplicate_line);

  a_mshr_reserved_ways :
  assert property (@(posedge clk_i) !rst_ni || reserved_ways_o == reserved);

  a_mshr_ar_id_unique :
  assert property (@(posedge clk_i) !rst_ni || !ar_valid || busy_q[ar_id] && !sent_q[ar_id]);

  a_mshr_ar_burst :
  assert property (@(posedge clk_i) !rst_ni || !ar_valid ||
      ar_addr == {line_q[ar_id], LineOffsetBits'(0)} && ar_len == 8'(Beats - 1));

  a_mshr_ar_stable :
  assert property (@(posedge clk_i) !rst_ni || !ar_held_q ||
      ar_valid && ar_id == ar_id_q && ar_addr == ar_addr_q);

  a_mshr_demand_first :
  assert property (@(posedge clk_i) !rst_ni || !ar_valid || ar_held_q || !prefetch_q[ar_id] ||
      !unsent_demand);

  a_mshr_ar_bound :
  assert property (@(posedge clk_i) !rst_ni || wait_over == '0);

  a_mshr_beat :
  assert property (@(posedge clk_i) !rst_ni || beat_valid == r_fire && (!r_fire ||
      beat_write == !discarded_q[r_id_i] && beat_index == beat_q[r_id_i] &&
      beat_line == line_q[r_id_i] && beat_set == set_q[r_id_i] && beat_way == way_q[r_id_i] &&
      beat_data == MshrDataBits'(r_data_i)));

  a_mshr_done :
  assert property (@(posedge clk_i) !rst_ni || done_valid == (r_fire && r_last) && (!done_valid ||
      done_id == r_id_i && done_prefetch == prefetch_q[r_id_i] &&
      done_install == (!discarded_q[r_id_i] && !discard_i && !error_q[r_id_i] &&
      r_resp_i == AxiRespOkay) &&
      done_error == (!discarded_q[r_id_i] && !discard_i &&
      (error_q[r_id_i] || r_resp_i != AxiRespOkay))));

  c_mshr_all_busy :
  cover property (@(posedge clk_i) rst_ni && busy_q == '1 && discarded_q != '0);

  c_mshr_discarded_line_again :
  cover property (@(posedge clk_i) rst_ni && alloc_i && !alloc_prefetch_i &&
      (busy_q & discarded_q) != '0 && line_q[0] == lookup_line && set_q[0] == lookup_set_i &&
      discarded_q[0]);

  c_mshr_interleaved_done :
  cover property (@(posedge clk_i) rst_ni && done_valid && done_install &&
      (outstanding_o & ~(4'b1 << done_id)) != '0);

  // Concurrent forms for simulation
`ifndef FORMAL
  for (genvar m = 0; m < Mshrs; m++) begin : g_mshr_check
    s_mshr_ar_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_i && !alloc_prefetch_i && free_id_o == 2'(m) |=>
        ##[0:ArBound] (ar_fire && ar_id == AxiIdBits'(m) || passed_q[m]));

    s_mshr_done_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_valid && done_id == 2'(m) |-> outstanding_o[m] ##1 !outstanding_o[m]);

    s_mshr_discarded_no_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        discarded_q[m] |-> !(match_o && match_id == 2'(m)));
  end

  s_mshr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_bad);

  s_mshr_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !match_bad);

  s_mshr_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate_line);

  s_mshr_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid && !ar_ready_i |=> ar_valid && $stable(
      ar_id
  ) && $stable(
      ar_addr
  ));

  s_mshr_ar_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid |-> busy_q[ar_id] && !sent_q[ar_id]);

  s_mshr_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid |-> ar_addr[LineOffsetBits-1:0] == '0 && ar_len == 8'(Beats - 1) &&
      ar_addr[AxiAddrBits-1:LineOffsetBits] == line_q[ar_id]);

  s_mshr_demand_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid && !$past(
      ar_valid && !ar_ready_i
  ) && prefetch_q[ar_id] |-> !unsent_demand);

  s_mshr_reserved_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_ways_o == reserved);

  s_mshr_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> beat_valid && beat_line == line_q[r_id_i] && beat_way == way_q[r_id_i] &&
      beat_index == beat_q[r_id_i] && beat_write == !discarded_q[r_id_i]);

  s_mshr_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire && r_last |-> done_valid && done_id == r_id_i &&
      !(done_install && (discarded_q[r_id_i] || discard_i)));
`endif

endmodule
