// Random environment for sq_pd_align with a transaction-level reference
module tb_pd_align_env
  import sq_pkg::*;
  import tb_pd_align_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter string Name = "large",
    parameter longint unsigned SeedDefault = 64'h5eed_0001,
    parameter int unsigned CyclesDefault = 100000
) (
    output logic done_o
);

  localparam int unsigned H = Cfg.FetchBytes / 2;
  localparam int unsigned W = Cfg.DecodeWidth;
  localparam int unsigned FetchBits = Cfg.FetchBytes * 8;
  localparam int unsigned MemHalfwords = 4096;
  localparam int unsigned LiveLimit = Cfg.FtqEntries - 4;
  localparam logic [47:0] PacketMask = ~48'(Cfg.FetchBytes - 1);

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Device under test
  logic f2_valid;
  sq_fetch_block_t f2_block;
  logic [FetchBits-1:0] f2_data;
  sq_exc_e f2_exc;
  logic f2_ready;
  sq_redirect_t redirect;
  sq_ftq_idx_t ftq_head;
  sq_pd_redirect_t pd_redirect;
  logic pd_summary_valid;
  sq_ftq_idx_t pd_summary_idx;
  sq_pd_summary_t pd_summary;
  logic [W-1:0] inst_valid;
  sq_inst_t [W-1:0] inst;
  logic inst_ready;

  sq_pd_align #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .f2_valid_i        (f2_valid),
      .f2_block_i        (f2_block),
      .f2_data_i         (f2_data),
      .f2_exc_i          (f2_exc),
      .f2_ready_o        (f2_ready),
      .redirect_i        (redirect),
      .ftq_head_i        (ftq_head),
      .pd_redirect_o     (pd_redirect),
      .pd_summary_valid_o(pd_summary_valid),
      .pd_summary_idx_o  (pd_summary_idx),
      .pd_summary_o      (pd_summary),
      .pd_pend_o         (),
      .pd_end_o          (),
      .pd_trail_valid_o  (),
      .pd_trail_half_o   (),
      .pd_count_o        (),
      .pend_valid_o      (),
      .pend_base_o       (),
      .pend_next_idx_o   (),
      .pend_set_i        (1'b0),
      .pend_set_idx_i    ('0),
      .pend_set_base_i   ('0),
      .pend_set_valid_i  (1'b0),
      .pend_set_half_i   ('0),
      .pend_set_skip_i   (1'b0),
      .pend_clear_i      (1'b0),
      .pend_skip_o       (),
      .inst_valid_o      (inst_valid),
      .inst_o            (inst),
      .inst_ready_i      (inst_ready)
  );

  // Arbiter: back end, then pre-decode, then override
  logic be_valid;
  sq_redir_kind_e be_kind;
  sq_ftq_idx_t be_idx;
  sq_offset_t be_offset;
  logic be_taken;
  sq_vaddr_t be_target;
  logic ov_valid;
  sq_ftq_idx_t ov_idx;
  sq_vaddr_t ov_target;

  always_comb begin
    redirect = '0;
    if (be_valid) begin
      redirect.valid = 1'b1;
      redirect.src = SqSrcBackend;
      redirect.kind = be_kind;
      redirect.ftq_idx = be_idx;
      redirect.offset = be_offset;
      redirect.taken = be_taken;
      redirect.target = be_target;
    end else if (pd_redirect.valid) begin
      redirect.valid = 1'b1;
      redirect.src = SqSrcPredecode;
      redirect.kind = SqRedirMispredict;
      redirect.ftq_idx = pd_redirect.ftq_idx;
      redirect.offset = sq_offset_t'(pd_redirect.end_offset);
      redirect.taken = pd_redirect.taken;
      redirect.target = pd_redirect.target;
    end else if (ov_valid) begin
      redirect.valid = 1'b1;
      redirect.src = SqSrcOverride;
      redirect.kind = SqRedirMispredict;
      redirect.ftq_idx = ov_idx;
      redirect.offset = sq_offset_t'(H - 1);
      redirect.taken = 1'b1;
      redirect.target = ov_target;
    end
  end

  // Coverage counters
  int unsigned cov_skip;
  int unsigned cov_pend_set;
  int unsigned cov_pend_used;
  int unsigned cov_pend_after_pd;
  int unsigned cov_pend_drop_order;
  int unsigned cov_pend_keep_override;
  int unsigned cov_edge_fault;
  int unsigned cov_edge_boundary;
  int unsigned cov_named_in_f3;
  int unsigned cov_rule_jump;
  int unsigned cov_rule_false_hit;
  int unsigned cov_rule_target;
  int unsigned cov_rule_ras;
  int unsigned cov_rule_cut;
  int unsigned cov_multi_cycle;
  int unsigned cov_partial_kill;
  int unsigned cov_third;
  int unsigned cov_rvc_illegal;
  int unsigned cov_backend;
  int unsigned cov_override_f2;
  int unsigned cov_empty_block;
  int unsigned cov_carry_inc;
  int unsigned cov_carry_dec;
  int unsigned cov_blocks;
  int unsigned cov_insts;
  int unsigned cov_stall;
  int errors;

  // Random numbers
  longint unsigned rng;

  function automatic longint unsigned rnd64();
    rng = rng ^ (rng >> 12);
    rng = rng ^ (rng << 25);
    rng = rng ^ (rng >> 27);
    return rng * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rnd(input int unsigned range);
    return int'((rnd64() >> 33) % longint'(range));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // Instruction memory, repeated over the address space
  logic [15:0] mem[MemHalfwords];

  function automatic logic [15:0] mem_half(input logic [47:0] addr);
    return mem[(addr>>1)%MemHalfwords];
  endfunction

  function automatic logic [4:0] pick_reg();
    case (rnd(
        4
    ))
      0: return 5'd0;
      1: return 5'd1;
      2: return 5'd5;
      default: return 5'(rnd(32));
    endcase
  endfunction

  function automatic logic [15:0] gen_compressed();
    logic [15:0] bits;
    int unsigned pick;
    pick = rnd(100);
    bits = 16'(rnd(65536));
    if (pick < 12) bits = {3'b101, bits[12:2], 2'b01};
    else if (pick < 22) bits = {2'b11, bits[13:2], 2'b01};
    else if (pick < 30) bits = {3'b100, bits[12], pick_reg(), 5'd0, 2'b10};
    else if (pick < 32) bits = 16'h0000;
    else if (bits[1:0] == 2'b11) bits[1:0] = 2'(rnd(3));
    return bits;
  endfunction

  function automatic logic [31:0] gen_wide();
    logic [31:0] bits;
    int unsigned pick;
    pick = rnd(100);
    bits = 32'(rnd64());
    if (pick < 12) begin
      if (chance(70))
        bits[31:12] = chance(50) ? 20'h0_0000 | 20'(rnd(512)) : 20'hF_FE00 | 20'(rnd(512));
      bits[11:0] = {pick_reg(), 7'b1101111};
    end else if (pick < 20) begin
      bits[19:0] = {pick_reg(), chance(90) ? 3'b000 : 3'(rnd(8)), pick_reg(), 7'b1100111};
    end else if (pick < 34) begin
      bits[6:0] = 7'b1100011;
    end else begin
      bits[1:0] = 2'b11;
    end
    return bits;
  endfunction

  task automatic fill_memory();
    int unsigned position;
    logic [31:0] bits;
    position = 0;
    while (position < MemHalfwords) begin
      if (chance(55)) begin
        mem[position] = gen_compressed();
        position++;
      end else begin
        bits = gen_wide();
        mem[position] = bits[15:0];
        if (position + 1 < MemHalfwords) mem[position+1] = bits[31:16];
        position += 2;
      end
    end

    // A jal across the 2 MiB boundary of every window, jumping back below it
    bits = {1'b1, 10'(rnd(1024)), 1'b1, 8'hFF, 5'd0, 7'b1101111};
    mem[MemHalfwords-1] = bits[15:0];
    mem[0] = bits[31:16];
  endtask

  function automatic logic [47:0] random_pc();
    logic [47:0] window;
    case (rnd(
        3
    ))
      0: window = 48'h0000_7FE0_0000;
      1: window = 48'h0000_0000_0000;
      default: window = 48'h1234_5678_9A00;
    endcase
    if (chance(25)) return window - 48'(2 * (rnd(16) + 1));
    return window + 48'(rnd(8192)) * 2 - 48'd8192;
  endfunction

  // Decoded instructions of one block
  typedef struct packed {
    logic signed [7:0] offset;
    logic [4:0] slot;
    logic wide;
    sq_cfi_e kind;
    logic [47:0] target;
    logic [31:0] bits;
    logic [31:0] expanded;
    logic illegal;
  } scan_inst_t;

  scan_inst_t scan_list[H+1];
  int unsigned scan_count;
  logic scan_pending;

  task automatic scan_add(input logic [47:0] base, input int offset, input logic [31:0] bits,
                          input logic wide);
    scan_inst_t entry;
    logic [47:0] pc;
    pc = base + 48'(2 * offset);
    entry.offset = 8'(offset);
    entry.slot = 5'(wide ? offset + 1 : offset);
    entry.wide = wide;
    entry.bits = bits;
    if (wide) begin
      entry.expanded = bits;
      entry.illegal  = 1'b0;
    end else begin
      rvc_model(bits[15:0], entry.expanded, entry.illegal);
    end
    entry.kind = entry.illegal ? SqCfiNone : kind_of(entry.expanded);
    entry.target = pc + direct_offset_of(entry.expanded);
    scan_list[scan_count] = entry;
    scan_count++;
  endtask

  task automatic scan_block(input logic [47:0] start, input logic use_pend,
                            input logic [15:0] pend_half);
    logic [47:0] base;
    int position;
    logic [15:0] half;
    base = start & PacketMask;
    scan_count = 0;
    scan_pending = 1'b0;
    if (use_pend) begin
      scan_add(base, -1, {mem_half(base), pend_half}, 1'b1);
      position = 1;
    end else begin
      position = int'((start - base) >> 1);
    end
    while (position < int'(H)) begin
      half = mem_half(base + 48'(2 * position));
      if (half[1:0] == 2'b11) begin
        if (position == int'(H) - 1) begin
          scan_pending = 1'b1;
          break;
        end
        scan_add(base, position, {mem_half(base + 48'(2 * position + 2)), half}, 1'b1);
        position += 2;
      end else begin
        scan_add(base, position, {16'b0, half}, 1'b0);
        position += 1;
      end
    end
  endtask

  function automatic logic direct_kind(input sq_cfi_e kind);
    return kind inside {SqCfiBranch, SqCfiJump, SqCfiCall};
  endfunction

  // Pending half and FTQ model
  logic m_pend_valid;
  logic [15:0] m_pend_half;
  logic [47:0] m_pend_base;
  sq_ftq_idx_t m_pend_owner;
  logic m_pend_from_pd;

  typedef struct packed {
    sq_ftq_idx_t idx;
    logic fired;
  } live_t;

  typedef struct packed {
    sq_ftq_idx_t idx;
    sq_offset_t offset;
    logic exc;
  } delivered_t;

  live_t live[$];
  delivered_t delivered[$];
  sq_inst_t expected[$];

  // Block in F2 and the block generator
  logic p_valid;
  sq_ftq_idx_t p_idx;
  logic [47:0] p_start;
  logic [47:0] p_next;
  sq_pred_t p_pred;
  sq_exc_e p_exc;
  sq_ftq_idx_t d_next_idx;
  logic [47:0] d_next_pc;
  logic d_halted;
  int unsigned d_gap;
  sq_ftq_idx_t cur_head;

  function automatic sq_ftq_idx_t age(input sq_ftq_idx_t idx);
    return sq_ftq_age(idx, cur_head, Cfg.FtqEntries);
  endfunction

  function automatic logic pend_matches(input sq_ftq_idx_t idx, input logic [47:0] start);
    return m_pend_valid && start == m_pend_base && idx == sq_ftq_next(m_pend_owner, Cfg.FtqEntries);
  endfunction

  function automatic logic [47:0] fall_through(input logic [47:0] start, input int end_slot);
    return (start & PacketMask) + 48'(2 * (end_slot + 1));
  endfunction

  task automatic gen_block();
    int unsigned mode;
    int unsigned cfis;
    int unsigned third_slot;
    logic taken;
    int end_slot;
    logic [47:0] target;
    int pick;

    p_idx = d_next_idx;
    p_start = d_next_pc;
    d_next_idx = sq_ftq_next(p_idx, Cfg.FtqEntries);
    p_exc = chance(3) ? (chance(50) ? SqExcPageFault : SqExcAccessFault) : SqExcNone;
    scan_block(p_start, pend_matches(p_idx, p_start), m_pend_half);

    cfis = 0;
    for (int i = 0; i < int'(scan_count); i++) if (scan_list[i].kind != SqCfiNone) cfis++;

    taken = 1'b0;
    end_slot = int'(H) - 1;
    target = '0;
    mode = rnd(100);
    if (mode < 40) begin
      // Consistent with pre-decode, branch directions at random
      int unsigned seen;
      seen = 0;
      for (int i = 0; i < int'(scan_count); i++) begin
        if (scan_list[i].kind == SqCfiNone) continue;
        seen++;
        if (scan_list[i].kind inside {SqCfiJump, SqCfiCall}) begin
          taken = 1'b1;
          end_slot = int'(scan_list[i].slot);
          target = chance(10) ? random_pc() : scan_list[i].target;
          break;
        end
        if (seen == 2 && cfis > 2) begin
          end_slot = int'(scan_list[i].slot);
          break;
        end
        if (scan_list[i].kind == SqCfiBranch && chance(35)) begin
          taken = 1'b1;
          end_slot = int'(scan_list[i].slot);
          target = chance(15) ? random_pc() : scan_list[i].target;
          break;
        end
        if (!direct_kind(scan_list[i].kind) && chance(50)) begin
          taken = 1'b1;
          end_slot = int'(scan_list[i].slot);
          target = random_pc();
          break;
        end
      end
    end else if (mode < 52) begin
      // Taken at any halfword: mostly a false hit
      taken = 1'b1;
      end_slot = (H < 16 && chance(10)) ? int'(rnd(16)) : int'(rnd(H));
      target = random_pc();
    end else if (mode < 72) begin
      end_slot = int'(H) - 1;
    end else if (mode < 82) begin
      end_slot = int'(rnd(H));
    end else if (cfis > 0) begin
      pick = int'(rnd(cfis));
      for (int i = 0; i < int'(scan_count); i++) begin
        if (scan_list[i].kind == SqCfiNone) continue;
        if (pick == 0) begin
          taken = 1'b1;
          end_slot = int'(scan_list[i].slot);
          target = chance(20) ? random_pc() : scan_list[i].target;
        end
        pick--;
      end
    end

    p_pred = '0;
    p_pred.taken = taken;
    p_pred.end_offset = sq_hw_t'(end_slot);
    third_slot = 0;
    for (int i = 0; i < int'(scan_count); i++) begin
      if (scan_list[i].kind != SqCfiNone && third_slot < 2) begin
        p_pred.slots[third_slot].valid  = 1'b1;
        p_pred.slots[third_slot].offset = sq_hw_t'(scan_list[i].slot);
        p_pred.slots[third_slot].kind   = scan_list[i].kind;
        third_slot++;
      end
    end
    // Now and then the predicted kind at a taken end asks for another return-stack action
    if (taken && chance(15)) begin
      for (int s = 0; s < 2; s++) begin
        if (p_pred.slots[s].valid && int'(p_pred.slots[s].offset) == end_slot) begin
          unique case (p_pred.slots[s].kind)
            SqCfiJump: p_pred.slots[s].kind = SqCfiCall;
            SqCfiCall: p_pred.slots[s].kind = SqCfiJump;
            SqCfiRet: p_pred.slots[s].kind = SqCfiInd;
            SqCfiInd: p_pred.slots[s].kind = SqCfiRet;
            SqCfiIndCall: p_pred.slots[s].kind = SqCfiInd;
            SqCfiRetCall: p_pred.slots[s].kind = SqCfiRet;
            default: ;
          endcase
        end
      end
    end
    p_next = taken ? target : fall_through(p_start, end_slot);
    d_next_pc = p_next;
    p_valid = 1'b1;
    live.push_back('{idx: p_idx, fired: 1'b0});
  endtask

  // A block delivered from the micro-op cache never reaches F2
  task automatic skip_block();
    logic [47:0] start;
    start = d_next_pc;
    live.push_back('{idx: d_next_idx, fired: 1'b1});
    d_next_idx = sq_ftq_next(d_next_idx, Cfg.FtqEntries);
    if (chance(40)) d_next_pc = start;
    else if (chance(50)) d_next_pc = fall_through(start, int'(H) - 1);
    else d_next_pc = random_pc();
    cov_skip++;
  endtask

  // Reference pre-decode of the block in F2
  logic e_pd_valid;
  logic e_pd_taken;
  sq_hw_t e_pd_end;
  logic [47:0] e_pd_target;
  sq_pd_summary_t e_summary;
  sq_inst_t e_insts[H+1];
  int unsigned e_count;
  logic e_pend_valid;
  logic [15:0] e_pend_half;
  logic e_used_pend;


  task automatic fail(input string message);
    errors++;
    $display("[%s] %0t ERROR %s", Name, $time, message);
    $error("[%s] %s", Name, message);
  endtask

  task automatic pd_model();
    logic [47:0] base;
    int start_slot;
    logic use_pend;
    logic pred_ok;
    int pred_end;
    int base_end;
    logic base_taken;
    int final_end;
    logic final_taken;
    logic [47:0] final_target;
    logic by_jump;
    int seen;
    int cfis;
    int third_slot;
    sq_target_t compressed;
    sq_inst_t entry;

    base = p_start & PacketMask;
    start_slot = int'((p_start - base) >> 1);
    use_pend = pend_matches(p_idx, p_start);
    e_used_pend = use_pend;
    if (m_pend_valid && !use_pend && p_start == m_pend_base) cov_pend_drop_order++;
    scan_block(p_start, use_pend, m_pend_half);

    e_summary = '0;
    e_pd_valid = 1'b0;
    e_pend_valid = 1'b0;
    e_pend_half = mem_half(base + 48'(2 * (H - 1)));
    e_count = 0;

    if (p_exc != SqExcNone) begin
      entry = '0;
      entry.ftq_idx = p_idx;
      entry.offset = use_pend ? -5'sd1 : sq_offset_t'(start_slot);
      entry.exc = p_exc;
      entry.exc_upper = use_pend;
      e_insts[0] = entry;
      e_count = 1;
      if (use_pend) cov_edge_fault++;
      return;
    end

    // Which end the prediction may keep
    pred_end = int'(p_pred.end_offset);
    pred_ok  = 1'b0;
    if (pred_end < int'(H)) begin
      if (!p_pred.taken && pred_end == int'(H) - 1) pred_ok = 1'b1;
      for (int i = 0; i < int'(scan_count); i++) begin
        if (scan_list[i].kind != SqCfiNone && int'(scan_list[i].slot) == pred_end) pred_ok = 1'b1;
      end
    end
    base_end = pred_ok ? pred_end : int'(H) - 1;
    base_taken = pred_ok && p_pred.taken;

    // Walk the control-flow instructions up to that end
    cfis = 0;
    for (int i = 0; i < int'(scan_count); i++) if (scan_list[i].kind != SqCfiNone) cfis++;
    final_end = base_end;
    final_taken = base_taken;
    final_target = '0;
    by_jump = 1'b0;
    seen = 0;
    for (int i = 0; i < int'(scan_count); i++) begin
      if (scan_list[i].kind == SqCfiNone) continue;
      if (int'(scan_list[i].slot) > base_end) break;
      seen++;
      if (scan_list[i].kind inside {SqCfiJump, SqCfiCall}) begin
        final_end = int'(scan_list[i].slot);
        final_taken = 1'b1;
        final_target = scan_list[i].target;
        by_jump = 1'b1;
        break;
      end
      if (seen == 2) begin
        third_slot = -1;
        for (int j = i + 1; j < int'(scan_count); j++) begin
          if (scan_list[j].kind != SqCfiNone && third_slot < 0)
            third_slot = int'(scan_list[j].slot);
        end
        if (third_slot >= 0 && third_slot <= base_end) begin
          final_end   = int'(scan_list[i].slot);
          final_taken = 1'b0;
          cov_rule_cut++;
          break;
        end
      end
      if (int'(scan_list[i].slot) == base_end) break;
    end
    if (final_taken && !by_jump) begin
      final_target = p_next;
      for (int i = 0; i < int'(scan_count); i++) begin
        if (int'(scan_list[i].slot) == final_end && direct_kind(scan_list[i].kind))
          final_target = scan_list[i].target;
      end
    end

    e_pd_valid = (final_end != pred_end) || (final_taken != p_pred.taken) ||
        (final_taken && final_target != p_next);

    // A taken end whose return-stack action differs from the predicted slot's is redirected too
    if (p_pred.taken) begin
      sq_cfi_e pd_kind;
      sq_cfi_e pred_kind;
      pd_kind   = SqCfiNone;
      pred_kind = SqCfiNone;
      for (int i = 0; i < int'(scan_count); i++) begin
        if (int'(scan_list[i].slot) == pred_end) pd_kind = scan_list[i].kind;
      end
      for (int s = 0; s < 2; s++) begin
        if (p_pred.slots[s].valid && int'(p_pred.slots[s].offset) == pred_end)
          pred_kind = p_pred.slots[s].kind;
      end
      if (sq_ras_op(pd_kind) != sq_ras_op(pred_kind)) begin
        if (!e_pd_valid) cov_rule_ras++;
        e_pd_valid = 1'b1;
      end
    end
    e_pd_taken = final_taken;
    e_pd_end = sq_hw_t'(final_end);
    e_pd_target = final_taken ? final_target : fall_through(p_start, final_end);
    if (e_pd_valid) begin
      if (by_jump) cov_rule_jump++;
      if (!pred_ok) cov_rule_false_hit++;
      if (pred_ok && final_end == pred_end && final_taken && p_pred.taken) cov_rule_target++;
    end

    // Summary of the whole scan
    seen = 0;
    for (int i = 0; i < int'(scan_count); i++) begin
      if (scan_list[i].kind == SqCfiNone) continue;
      if (seen < 2) begin
        e_summary.cfi[seen].valid  = 1'b1;
        e_summary.cfi[seen].offset = sq_hw_t'(scan_list[i].slot);
        e_summary.cfi[seen].kind   = scan_list[i].kind;
        if (direct_kind(scan_list[i].kind)) begin
          compressed = sq_target_compress(p_start, scan_list[i].target);
          e_summary.cfi[seen].target_lo = compressed.lo;
          e_summary.cfi[seen].carry = compressed.carry;
          if (compressed.carry == SqCarryInc) cov_carry_inc++;
          if (compressed.carry == SqCarryDec) cov_carry_dec++;
        end
      end
      seen++;
    end
    e_summary.third = (seen > 2);
    if (seen > 2) cov_third++;

    // Instructions up to the final end
    for (int i = 0; i < int'(scan_count); i++) begin
      if (int'(scan_list[i].slot) > final_end) break;
      entry = '0;
      entry.ftq_idx = p_idx;
      entry.offset = sq_offset_t'(scan_list[i].offset);
      entry.rvc = !scan_list[i].wide;
      entry.rvc_illegal = !scan_list[i].wide && scan_list[i].illegal;
      entry.bits = scan_list[i].wide ? scan_list[i].bits :
          (scan_list[i].illegal ? scan_list[i].bits : scan_list[i].expanded);
      e_insts[e_count] = entry;
      e_count++;
    end
    if (use_pend && p_start[20:0] == 0 && scan_count > 0 && direct_kind(scan_list[0].kind))
      cov_edge_boundary++;
    e_pend_valid = (final_end == int'(H) - 1) && !final_taken && scan_pending;
  endtask

  // Drive one cycle
  task automatic drive();
    if (!p_valid && !d_halted && live.size() < LiveLimit) begin
      if (d_gap > 0) d_gap--;
      else begin
        if (chance(4) && live.size() + 1 < LiveLimit) skip_block();
        gen_block();
      end
    end

    cur_head = (live.size() > 0) ? live[0].idx : d_next_idx;
    ftq_head = cur_head;
    f2_valid = p_valid;
    f2_block = '0;
    f2_data  = '0;
    f2_exc   = SqExcNone;
    if (p_valid) begin
      f2_block.ftq_idx = p_idx;
      f2_block.start_pc = p_start;
      f2_block.next_pc = p_next;
      f2_block.pred = p_pred;
      for (int i = 0; i < int'(H); i++)
      f2_data[16*i+:16] = mem_half((p_start & PacketMask) + 48'(2 * i));
      f2_exc = p_exc;
    end
    inst_ready = chance(75);

    // Back-end redirects name a delivered instruction
    be_valid = 1'b0;
    be_kind = SqRedirMispredict;
    be_idx = '0;
    be_offset = '0;
    be_taken = 1'b0;
    be_target = '0;
    if (delivered.size() > 0) begin
      int trap_at;
      trap_at = -1;
      for (int i = 0; i < delivered.size(); i++) if (delivered[i].exc && trap_at < 0) trap_at = i;
      if (trap_at >= 0 && chance(30)) begin
        be_valid = 1'b1;
        be_kind = SqRedirTrap;
        be_idx = delivered[trap_at].idx;
        be_offset = delivered[trap_at].offset;
        be_target = random_pc();
      end else if (expected.size() > 0 && rnd(1000) < 5) begin
        // Beyond the contract: name an instruction F3 still holds, to expose its offset rule
        int pick;
        pick = int'(rnd(expected.size()));
        be_valid = 1'b1;
        be_kind = sq_redir_kind_e'(rnd(4));
        be_idx = expected[pick].ftq_idx;
        be_offset = expected[pick].offset;
        be_target = random_pc();
        cov_named_in_f3++;
      end else if (chance(2)) begin
        int pick;
        pick = int'(rnd(delivered.size()));
        be_valid = 1'b1;
        be_kind = sq_redir_kind_e'(rnd(4));
        be_idx = delivered[pick].idx;
        be_offset = delivered[pick].offset;
        be_taken = chance(50);
        be_target = random_pc();
      end
    end

    // Overrides name the block in F2 or the next one
    ov_valid = 1'b0;
    ov_idx = '0;
    ov_target = '0;
    if (chance(2)) begin
      ov_valid = 1'b1;
      ov_idx = (p_valid && chance(60)) ? p_idx : d_next_idx;
      ov_target = random_pc();
    end
  endtask

  function automatic logic redirect_kills(input sq_ftq_idx_t idx, input sq_offset_t offset,
                                          input logic per_instruction);
    logic inclusive;
    if (!redirect.valid) return 1'b0;
    if (age(idx) > age(redirect.ftq_idx)) return 1'b1;
    if (redirect.src == SqSrcOverride && idx == redirect.ftq_idx) return 1'b1;
    if (per_instruction && redirect.src == SqSrcBackend && idx == redirect.ftq_idx) begin
      inclusive = (redirect.kind == SqRedirReplay) || (redirect.kind == SqRedirTrap);
      return (offset > redirect.offset) || (inclusive && offset == redirect.offset);
    end
    return 1'b0;
  endfunction

  function automatic logic block_done(input live_t entry);
    if (!entry.fired) return 1'b0;
    foreach (expected[i]) if (expected[i].ftq_idx == entry.idx) return 1'b0;
    foreach (delivered[i]) if (delivered[i].idx == entry.idx && delivered[i].exc) return 1'b0;
    return 1'b1;
  endfunction

  // Check outputs and advance the reference at the end of the cycle
  task automatic check_and_step(input int cycle);
    logic fire;
    logic f2_killed;
    logic expect_ready;
    int lanes;
    int expect_lanes;
    int held_before;
    sq_inst_t got;
    sq_inst_t want;
    live_t kept[$];
    delivered_t kept_delivered[$];
    sq_inst_t kept_expected[$];
    logic [47:0] pd_target;

    fire = f2_valid && f2_ready;
    f2_killed = p_valid && redirect_kills(p_idx, '0, 1'b0);

    // F2 handshake
    expect_ready = (expected.size() == 0) || (inst_ready && expected.size() <= W);
    if (cycle > 0 && f2_ready !== expect_ready) begin
      fail($sformatf(
           "f2_ready %0b, expected %0b (%0d instructions left)",
           f2_ready,
           expect_ready,
           expected.size()
           ));
    end

    // Pre-decode results
    if (fire) begin
      pd_model();
      if (pd_redirect.valid !== e_pd_valid) begin
        fail($sformatf(
             "block %0d pc %h pred t%0b e%0d next %h: pd redirect %0b, expected %0b",
             p_idx,
             p_start,
             p_pred.taken,
             p_pred.end_offset,
             p_next,
             pd_redirect.valid,
             e_pd_valid
             ));
      end else if (e_pd_valid && (pd_redirect.ftq_idx !== p_idx ||
                                  pd_redirect.taken !== e_pd_taken ||
                                  pd_redirect.end_offset !== e_pd_end ||
                                  pd_redirect.target !== e_pd_target)) begin
        fail($sformatf(
             "block %0d pc %h: pd redirect t%0b e%0d %h, expected t%0b e%0d %h",
             p_idx,
             p_start,
             pd_redirect.taken,
             pd_redirect.end_offset,
             pd_redirect.target,
             e_pd_taken,
             e_pd_end,
             e_pd_target
             ));
      end
      if (pd_summary_valid !== !f2_killed) begin
        fail($sformatf(
             "block %0d: summary valid %0b, killed %0b", p_idx, pd_summary_valid, f2_killed));
      end else if (pd_summary_valid && (pd_summary_idx !== p_idx || pd_summary !== e_summary)) begin
        fail($sformatf(
             "block %0d pc %h: summary %h, expected %h", p_idx, p_start, pd_summary, e_summary));
      end
    end else if (pd_redirect.valid || pd_summary_valid) begin
      fail("pre-decode result without a block leaving F2");
    end

    // Instructions
    lanes = 0;
    for (int lane = 0; lane < int'(W); lane++) if (inst_valid[lane]) lanes = lane + 1;
    for (int lane = 0; lane < lanes; lane++) begin
      if (!inst_valid[lane]) fail("instruction lanes not packed");
    end
    expect_lanes = (expected.size() < W) ? expected.size() : int'(W);
    if (lanes != expect_lanes) begin
      fail($sformatf("%0d lanes offered, expected %0d", lanes, expect_lanes));
    end
    if (lanes > 0 && !inst_ready) cov_stall++;
    if (inst_ready) begin
      for (int lane = 0; lane < lanes && expected.size() > 0; lane++) begin
        got  = inst[lane];
        want = expected.pop_front();
        if (got !== want) begin
          fail($sformatf(
               "lane %0d: idx %0d off %0d rvc %0b ill %0b bits %h exc %0d up %0b, expected idx %0d off %0d rvc %0b ill %0b bits %h exc %0d up %0b",
               lane,
               got.ftq_idx,
               got.offset,
               got.rvc,
               got.rvc_illegal,
               got.bits,
               got.exc,
               got.exc_upper,
               want.ftq_idx,
               want.offset,
               want.rvc,
               want.rvc_illegal,
               want.bits,
               want.exc,
               want.exc_upper
               ));
        end
        delivered.push_back('{idx: got.ftq_idx, offset: got.offset, exc: got.exc != SqExcNone});
        if (got.rvc_illegal) cov_rvc_illegal++;
        cov_insts++;
      end
    end

    // Redirect effects on what is held and delivered
    if (redirect.valid) begin
      held_before = 0;
      foreach (expected[i]) begin
        if (redirect.src == SqSrcBackend && expected[i].ftq_idx == redirect.ftq_idx) held_before++;
        if (!redirect_kills(expected[i].ftq_idx, expected[i].offset, 1'b1))
          kept_expected.push_back(expected[i]);
      end
      if (held_before > 0) cov_partial_kill++;
      expected = kept_expected;
      foreach (delivered[i]) begin
        if (!redirect_kills(delivered[i].idx, delivered[i].offset, 1'b1))
          kept_delivered.push_back(delivered[i]);
      end
      delivered = kept_delivered;
      foreach (live[i]) begin
        if (!(age(
                live[i].idx
            ) > age(
                redirect.ftq_idx
            ) || (redirect.src == SqSrcOverride && live[i].idx == redirect.ftq_idx)))
          kept.push_back(live[i]);
      end
      live = kept;
      if (redirect.src == SqSrcBackend) cov_backend++;
    end

    // Block leaving F2
    pd_target = redirect.target;
    if (fire && !f2_killed) begin
      cov_blocks++;
      if (e_count == 0) cov_empty_block++;
      if (e_count > W) cov_multi_cycle++;
      if (e_used_pend) begin
        cov_pend_used++;
        if (m_pend_from_pd) cov_pend_after_pd++;
      end
      for (int i = 0; i < int'(e_count); i++) expected.push_back(e_insts[i]);
      foreach (live[i]) if (live[i].idx == p_idx) live[i].fired = 1'b1;
      m_pend_valid = e_pend_valid;
      m_pend_half = e_pend_half;
      m_pend_base = (p_start & PacketMask) + 48'(Cfg.FetchBytes);
      m_pend_owner = p_idx;
      m_pend_from_pd = e_pd_valid;
      if (e_pend_valid) cov_pend_set++;
      p_valid   = 1'b0;
      d_next_pc = (redirect.valid && redirect.src == SqSrcPredecode) ? pd_target : p_next;
      if (p_exc != SqExcNone) d_halted = 1'b1;
      d_gap = chance(80) ? 0 : rnd(4);
    end

    // Redirect effects on the pending half and the block generator
    if (redirect.valid) begin
      d_halted = 1'b0;
      case (redirect.src)
        SqSrcBackend: begin
          m_pend_valid = 1'b0;
          p_valid = 1'b0;
          d_next_idx = sq_ftq_next(redirect.ftq_idx, Cfg.FtqEntries);
          d_next_pc = redirect.target;
        end
        SqSrcOverride: begin
          if (m_pend_valid) begin
            if (age(redirect.ftq_idx) > age(m_pend_owner)) cov_pend_keep_override++;
            else m_pend_valid = 1'b0;
          end
          if (p_valid && redirect.ftq_idx == p_idx) begin
            p_valid = 1'b0;
            d_next_idx = p_idx;
            d_next_pc = p_start;
            cov_override_f2++;
          end
        end
        default: ;
      endcase
    end

    // Commit in order
    kept_delivered = {};
    if (live.size() > 0 && chance(
            40
        ) && block_done(
            live[0]
        ) && !(p_valid && live[0].idx == p_idx)) begin
      foreach (delivered[i]) begin
        if (delivered[i].idx != live[0].idx) kept_delivered.push_back(delivered[i]);
      end
      delivered = kept_delivered;
      void'(live.pop_front());
    end
  endtask

  task automatic require(input string name, input int unsigned count);
    if (count == 0) fail($sformatf("scenario never exercised: %s", name));
  endtask

  initial begin
    longint unsigned seed;
    int unsigned cycles;
    done_o = 1'b0;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = SeedDefault;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = CyclesDefault;
    rng = seed ^ 64'h9E37_79B9_7F4A_7C15 ^ longint'(H);
    if (rng == 0) rng = 1;
    fill_memory();

    m_pend_valid = 1'b0;
    m_pend_from_pd = 1'b0;
    p_valid = 1'b0;
    d_next_idx = '0;
    d_next_pc = random_pc();
    d_halted = 1'b0;
    d_gap = 0;
    cur_head = '0;
    f2_valid = 1'b0;
    f2_block = '0;
    f2_data = '0;
    f2_exc = SqExcNone;
    ftq_head = '0;
    inst_ready = 1'b0;
    be_valid = 1'b0;
    be_kind = SqRedirMispredict;
    be_idx = '0;
    be_offset = '0;
    be_taken = 1'b0;
    be_target = '0;
    ov_valid = 1'b0;
    ov_idx = '0;
    ov_target = '0;

    // Assert reset with an edge so the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (f2_ready !== 1'b0 || inst_valid !== '0) fail("ports active during reset");
    rst_n = 1'b1;

    for (int cycle = 0; cycle < int'(cycles); cycle++) begin
      drive();
      #7;
      check_and_step(cycle);
      @(posedge clk);
      #1;
    end

    require("pending half set", cov_pend_set);
    require("edge instruction delivered", cov_pend_used);
    require("edge after a pre-decode redirect to the next packet", cov_pend_after_pd);
    require("pending half dropped for a block out of order", cov_pend_drop_order);
    require("pending half kept across an override", cov_pend_keep_override);
    require("edge instruction with a fault", cov_edge_fault);
    require("direct edge instruction at a 2 MiB boundary", cov_edge_boundary);
    require("back-end redirect naming an instruction still in F3", cov_named_in_f3);
    require("redirect to an unpredicted jump", cov_rule_jump);
    require("redirect after a false hit", cov_rule_false_hit);
    require("redirect to a corrected target", cov_rule_target);
    require("redirect for a return-stack action alone", cov_rule_ras);
    require("block cut after its second branch", cov_rule_cut);
    require("block over several cycles", cov_multi_cycle);
    require("back-end redirect into the block in F3", cov_partial_kill);
    require("third control-flow instruction", cov_third);
    require("reserved compressed encoding", cov_rvc_illegal);
    require("override of the block in F2", cov_override_f2);
    require("block with nothing to deliver", cov_empty_block);
    require("target with upper increment", cov_carry_inc);
    require("target with upper decrement", cov_carry_dec);
    require("micro-op cache block skipped", cov_skip);
    $display("[%s] %0d cycles, %0d blocks, %0d instructions, %0d back-end redirects, %0d errors",
             Name, cycles, cov_blocks, cov_insts, cov_backend, errors);
    $display("[%s] pending half: %0d set, %0d used, %0d after pd, %0d dropped, %0d kept (override)",
             Name, cov_pend_set, cov_pend_used, cov_pend_after_pd, cov_pend_drop_order,
             cov_pend_keep_override);
    $display("[%s] pd redirects: %0d jump, %0d false hit, %0d target, %0d cut; %0d multi-cycle",
             Name, cov_rule_jump, cov_rule_false_hit, cov_rule_target, cov_rule_cut,
             cov_multi_cycle);
    done_o = 1'b1;
  end

endmodule
