// Testbench shared state: random numbers, trace, memory image, page map and the expected decode
package sq_tb_pkg;
  import sq_pkg::*;

  typedef longint unsigned u64_t;

  localparam u64_t StubPc = 64'h0000_0000_9000_0000;
  localparam int unsigned MretInsn = 32'h3020_0073;
  localparam int unsigned JumpSelf = 32'h0000_006f;

  // Deterministic generator, so that every simulator draws the same values from a seed
  class sq_tb_rng;
    u64_t state;

    function new(u64_t seed);
      state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'h632b_e59b_d9b4_e019;
      if (state == 0) state = 1;
    endfunction

    function u64_t next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + int'(next() % u64_t'(high - low + 1));
    endfunction

    // True with a probability of per_mille / 1000
    function bit chance(int unsigned per_mille);
      return (next() % 1000) < u64_t'(per_mille);
    endfunction
  endclass

  // Plusarg knobs of one run
  class sq_tb_knobs;
    string test_name;
    string build_name;
    int unsigned seed;
    string trace_file;
    string image_file;
    int unsigned ready_pct;
    int unsigned mispredict_delay;
    int unsigned commit_pct;
    int unsigned commit_early;
    int unsigned commit_pair_pct;
    int unsigned replay_rate;
    int unsigned trap_rate;
    int unsigned replay_even;
    int unsigned fence_redirect_pct;
    int unsigned fence_trap_pct;
    int unsigned burst_pct;
    int unsigned burst_gap_max;
    int unsigned burst_max;
    int unsigned sfence_pct;
    int unsigned ctx_pct;
    int unsigned translate;
    int unsigned page_mix;
    int unsigned nx_pct;
    int unsigned pmp_pct;
    int unsigned axi_err_pct;
    int unsigned axi_ready_pct;
    int unsigned axi_lat_max;
    int unsigned axi_interleave;
    int unsigned tlb_ready_pct;
    int unsigned tlb_lat_max;
    int unsigned reset_at;
    int unsigned watchdog;
    int unsigned max_cycles;
    int unsigned delivery_after;
    int unsigned delivery_cycles;
    int unsigned ctrl;
    int unsigned ctrl_at;
    int unsigned ctrl_to;
    int unsigned max_errors;
    int unsigned verbose;
    string make_target;

    function int unsigned get(string name, int unsigned fallback);
      int unsigned value;
      if ($value$plusargs({name, "=%d"}, value)) return value;
      return fallback;
    endfunction

    function string get_string(string name, string fallback);
      string value;
      if ($value$plusargs({name, "=%s"}, value)) return value;
      return fallback;
    endfunction

    function new();
      test_name = get_string("test", "unnamed");
      build_name = get_string("build", "large");
      seed = get("seed", 1);
      trace_file = get_string("trace", "trace.txt");
      image_file = get_string("image", "image.txt");
      ready_pct = get("ready_pct", 80);
      mispredict_delay = get("mispredict_delay", 6);
      commit_pct = get("commit_pct", 70);
      commit_early = get("commit_early", 0);
      commit_pair_pct = get("commit_pair_pct", 50);
      replay_rate = get("replay_rate", 0);
      trap_rate = get("trap_rate", 0);
      replay_even = get("replay_even", 0);
      fence_redirect_pct = get("fence_redirect_pct", 0);
      fence_trap_pct = get("fence_trap_pct", 0);
      burst_pct = get("burst_pct", 0);
      burst_gap_max = get("burst_gap_max", 1);
      burst_max = get("burst_max", 3);
      sfence_pct = get("sfence_pct", 0);
      ctx_pct = get("ctx_pct", 0);
      translate = get("translate", 0);
      page_mix = get("page_mix", 0);
      nx_pct = get("nx_pct", 0);
      pmp_pct = get("pmp_pct", 0);
      axi_err_pct = get("axi_err_pct", 0);
      axi_ready_pct = get("axi_ready_pct", 80);
      axi_lat_max = get("axi_lat_max", 20);
      axi_interleave = get("axi_interleave", 1);
      tlb_ready_pct = get("tlb_ready_pct", 80);
      tlb_lat_max = get("tlb_lat_max", 12);
      reset_at = get("reset_at", 0);
      watchdog = get("watchdog", 20000);
      max_cycles = get("max_cycles", 3000000);
      delivery_after = get("delivery_after", 0);
      delivery_cycles = get("delivery_cycles", 10000);
      ctrl = get("ctrl", 1023);
      ctrl_at = get("ctrl_at", 0);
      ctrl_to = get("ctrl_to", ctrl);
      max_errors = get("max_errors", 10);
      verbose = get("verbose", 0);
      make_target =
          $sformatf("make -f dv/dv.mk run TEST=%s BUILD=%s SEED=%0d", test_name, build_name, seed);
    endfunction
  endclass

  // Committed instruction stream from the ISA simulator
  typedef struct {
    u64_t pc;
    int unsigned insn;
    bit rvc;
    int first_store;
    int store_count;
  } sq_tb_insn_t;

  typedef struct {
    u64_t addr;
    int unsigned size;
    u64_t data;
  } sq_tb_store_t;

  class sq_tb_trace;
    sq_tb_insn_t insns[$];
    sq_tb_store_t stores[$];
    u64_t entry_pc;
    u64_t end_pc;

    function bit load(string path);
      int fd;
      int code;
      string tag;
      sq_tb_insn_t insn;
      sq_tb_store_t store;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while (!$feof(
          fd
      )) begin
        tag  = "";
        code = $fscanf(fd, "%s", tag);
        if (code != 1) break;
        if (tag == "I") begin
          code = $fscanf(fd, "%h %h", insn.pc, insn.insn);
          insn.rvc = (insn.insn[1:0] != 2'b11);
          insn.first_store = stores.size();
          insn.store_count = 0;
          insns.push_back(insn);
        end else if (tag == "S") begin
          code = $fscanf(fd, "%h %d %h", store.addr, store.size, store.data);
          stores.push_back(store);
          insns[$].store_count++;
        end else if (tag == "E") begin
          code = $fscanf(fd, "%h", entry_pc);
        end else if (tag == "X") begin
          code = $fscanf(fd, "%h", end_pc);
        end
      end
      $fclose(fd);
      return insns.size() > 0;
    endfunction

    function u64_t length_bytes(int index);
      return insns[index].rvc ? 2 : 4;
    endfunction

    function u64_t successor(int index);
      return (index + 1 < insns.size()) ? insns[index+1].pc : end_pc;
    endfunction
  endclass

  // Sparse physical memory in 64-bit words
  class sq_tb_memory;
    u64_t words[u64_t];

    function u64_t read64(u64_t paddr);
      u64_t key = paddr >> 3;
      if (words.exists(key)) return words[key];
      return 0;
    endfunction

    function void write(u64_t paddr, int unsigned size, u64_t data);
      for (int unsigned i = 0; i < size; i++) begin
        u64_t byte_addr = paddr + i;
        u64_t word = read64(byte_addr);
        int unsigned shift = 8 * int'(byte_addr[2:0]);
        word = (word & ~(64'hff << shift)) | (((data >> (8 * i)) & 64'hff) << shift);
        words[byte_addr>>3] = word;
      end
    endfunction

    function void copy_page(u64_t from_paddr, u64_t to_paddr, bit poison);
      for (int unsigned i = 0; i < 512; i++) begin
        words[(to_paddr>>3)+i] = read64(from_paddr + 8 * i);
        if (poison) words[(from_paddr>>3)+i] = 0;
      end
    endfunction
  endclass

  // Leaf mapping of one page or superpage
  typedef struct {
    bit valid;
    u64_t paddr;
    sq_page_size_e size;
    bit x;
    bit u;
    bit g;
    bit pmp_x;
    bit access_fault;
  } sq_tb_leaf_t;

  function automatic int unsigned sq_tb_page_shift(sq_page_size_e size);
    case (size)
      SqPage2M: return 21;
      SqPage1G: return 30;
      SqPage512G: return 39;
      default: return 12;
    endcase
  endfunction

  // Walker view of the address space; also the record of what the walker has granted
  class sq_tb_pagemap;
    bit translate;
    sq_tb_leaf_t leaves[4][u64_t];
    bit pmp_deny[u64_t];
    bit axi_error[u64_t];
    bit granted[4][u64_t];
    u64_t next_frame;
    int unsigned superpages;

    function new();
      translate  = 0;
      next_frame = 64'h10_0000;
    endfunction

    function bit lookup(u64_t vaddr, output sq_tb_leaf_t leaf, output int level);
      for (int i = 0; i < 4; i++) begin
        u64_t key = vaddr >> sq_tb_page_shift(sq_page_size_e'(i));
        if (leaves[i].exists(key)) begin
          leaf  = leaves[i][key];
          level = i;
          return 1;
        end
      end
      level = 0;
      leaf  = '{valid: 0, paddr: 0, size: SqPage4K, x: 0, u: 0, g: 0, pmp_x: 0, access_fault: 0};
      return 0;
    endfunction

    function u64_t to_physical(u64_t vaddr);
      sq_tb_leaf_t leaf;
      int level;
      if (!translate) return vaddr;
      if (!lookup(vaddr, leaf, level)) return vaddr | 64'h8000_0000_0000_0000;
      return leaf.paddr + (vaddr & ((64'd1 << sq_tb_page_shift(leaf.size)) - 1));
    endfunction

    // Fetch outcome of one byte address under the current map
    function sq_exc_e fetch_outcome(u64_t vaddr, sq_priv_e priv, sq_satp_mode_e mode);
      sq_tb_leaf_t leaf;
      int level;
      bit use_map = translate && (priv != SqPrivM) && (mode != SqSatpBare);
      if (use_map && mode == SqSatpSv39 && (vaddr[47:39] != {9{vaddr[38]}})) return SqExcPageFault;
      if (!use_map) begin
        if (pmp_deny.exists(vaddr >> 12)) return SqExcAccessFault;
        if (axi_error.exists(vaddr >> 6)) return SqExcAccessFault;
        return SqExcNone;
      end
      if (!lookup(vaddr, leaf, level)) return SqExcPageFault;
      if (!leaf.valid || !leaf.x) return SqExcPageFault;
      if ((priv == SqPrivU) != leaf.u) return SqExcPageFault;
      if (!leaf.pmp_x || leaf.access_fault) return SqExcAccessFault;
      if (axi_error.exists(to_physical(vaddr) >> 6)) return SqExcAccessFault;
      return SqExcNone;
    endfunction

    // Shared-TLB answer, computed when the request is taken
    function sq_tlb_rsp_t answer(sq_tlb_req_t req);
      sq_tlb_rsp_t rsp;
      sq_tb_leaf_t leaf;
      int level;
      u64_t vaddr = u64_t'(req.vpn) << 12;
      rsp = '0;
      if (!translate || req.priv == SqPrivM || req.mode == SqSatpBare) begin
        rsp.ppn = sq_ppn_t'(req.vpn);
        rsp.size = SqPage4K;
        rsp.x = 1'b1;
        rsp.u = (req.priv == SqPrivU);
        rsp.g = 1'b1;
        rsp.pmp_x = !pmp_deny.exists(u64_t'(req.vpn));
      end else if (!lookup(vaddr, leaf, level) || !leaf.valid) begin
        rsp.page_fault = 1'b1;
      end else begin
        rsp.ppn = sq_ppn_t'(leaf.paddr >> 12);
        rsp.size = leaf.size;
        rsp.x = leaf.x;
        rsp.u = leaf.u;
        rsp.g = leaf.g;
        rsp.pmp_x = leaf.pmp_x;
        rsp.access_fault = leaf.access_fault;
      end
      if (!rsp.page_fault && !rsp.access_fault && rsp.pmp_x) begin
        int unsigned shift = sq_tb_page_shift(rsp.size);
        granted[int'(rsp.size)][(u64_t'(rsp.ppn)<<12)>>shift] = 1'b1;
      end
      return rsp;
    endfunction

    function bit was_granted(u64_t paddr);
      for (int i = 0; i < 4; i++) begin
        if (granted[i].exists(paddr >> sq_tb_page_shift(sq_page_size_e'(i)))) return 1;
      end
      return 0;
    endfunction

    function void forget_grants();
      for (int i = 0; i < 4; i++) granted[i].delete();
    endfunction

    function u64_t new_frame(sq_page_size_e size);
      int unsigned shift = sq_tb_page_shift(size);
      u64_t base;
      if (size == SqPage4K) begin
        base = next_frame << 12;
        next_frame = next_frame + 1 + (next_frame % 3);
        return base;
      end
      // Superpages sit in their own aligned regions above the 4 KiB frames
      base = ((u64_t'(size) + 1) << 44) + (u64_t'(superpages) * 5 << shift);
      superpages++;
      return base;
    endfunction

    // Lay the program out in physical memory, optionally through a scrambled translation
    function void build(u64_t image[u64_t], u64_t touched_pages[$], u64_t code_lines[u64_t][$],
                        sq_tb_memory mem, sq_tb_rng rng, sq_tb_knobs knobs);
      u64_t regions[u64_t];
      for (int i = 0; i < 4; i++) leaves[i].delete();
      pmp_deny.delete();
      axi_error.delete();
      forget_grants();
      mem.words.delete();
      translate  = (knobs.translate != 0);
      next_frame = 64'h10_0000 + rng.range(0, 4095);
      superpages = rng.range(0, 7);
      if (translate) begin
        foreach (touched_pages[i]) regions[touched_pages[i]>>9] = 1;
        foreach (regions[region]) begin
          sq_page_size_e size = SqPage4K;
          int unsigned   pick = rng.range(0, 99);
          if (knobs.page_mix != 0 && pick < 30) size = SqPage2M;
          if (knobs.page_mix != 0 && pick >= 30 && pick < 40) size = SqPage1G;
          if (knobs.page_mix != 0 && pick >= 40 && pick < 45 && knobs.translate == 2)
            size = SqPage512G;
          if (size != SqPage4K) begin
            int unsigned shift = sq_tb_page_shift(size);
            u64_t key = (region << 21) >> shift;
            if (!leaves[int'(size)].exists(key) && !covered(region << 21)) begin
              sq_tb_leaf_t leaf = '{
                  valid: 1,
                  paddr: new_frame(size),
                  size: size,
                  x: 1,
                  u: 0,
                  g: rng.chance(500),
                  pmp_x: 1,
                  access_fault: 0
              };
              leaves[int'(size)][key] = leaf;
            end
          end
        end
        foreach (touched_pages[i]) begin
          if (!covered(touched_pages[i] << 12)) begin
            sq_tb_leaf_t leaf = '{
                valid: 1,
                paddr: new_frame(SqPage4K),
                size: SqPage4K,
                x: 1,
                u: 0,
                g: rng.chance(500),
                pmp_x: 1,
                access_fault: 0
            };
            leaves[0][touched_pages[i]] = leaf;
          end
        end
      end
      foreach (image[vword]) mem.words[to_physical(vword<<3)>>3] = image[vword];
      // Faults go to pages and lines that the program fetches from
      foreach (code_lines[page]) begin
        u64_t vaddr = page << 12;
        if (vaddr == (StubPc >> 12) << 12) continue;
        if (rng.range(0, 99) < knobs.nx_pct) revoke(vaddr);
        if (rng.range(0, 99) < knobs.pmp_pct) deny_pmp(vaddr);
        foreach (code_lines[page][i]) begin
          if (rng.range(0, 99) < knobs.axi_err_pct)
            axi_error[to_physical(code_lines[page][i]<<6)>>6] = 1;
        end
      end
    endfunction

    function bit covered(u64_t vaddr);
      sq_tb_leaf_t leaf;
      int level;
      return lookup(vaddr, leaf, level);
    endfunction

    // Take execute permission away from the page holding vaddr
    function void revoke(u64_t vaddr);
      sq_tb_leaf_t leaf;
      int level;
      if (!translate) return;
      if (lookup(vaddr, leaf, level)) begin
        u64_t key = vaddr >> sq_tb_page_shift(sq_page_size_e'(level));
        if (level == 0 && rng_bit(vaddr)) leaves[level][key].valid = 1'b0;
        else leaves[level][key].x = 1'b0;
      end
    endfunction

    local function bit rng_bit(u64_t vaddr);
      return vaddr[12] ^ vaddr[13] ^ vaddr[15];
    endfunction

    function void deny_pmp(u64_t vaddr);
      sq_tb_leaf_t leaf;
      int level;
      if (!translate) begin
        pmp_deny[vaddr>>12] = 1'b1;
        return;
      end
      if (lookup(vaddr, leaf, level))
        leaves[level][vaddr>>sq_tb_page_shift(sq_page_size_e'(level))].pmp_x = 1'b0;
    endfunction

    // Demand paging: make a faulting address fetchable again
    function void repair(u64_t vaddr);
      sq_tb_leaf_t leaf;
      int level;
      pmp_deny.delete(vaddr >> 12);
      axi_error.delete(vaddr >> 6);
      if (!translate) return;
      axi_error.delete(to_physical(vaddr) >> 6);
      if (lookup(vaddr, leaf, level)) begin
        u64_t key = vaddr >> sq_tb_page_shift(sq_page_size_e'(level));
        leaves[level][key].valid = 1'b1;
        leaves[level][key].x = 1'b1;
        leaves[level][key].pmp_x = 1'b1;
        leaves[level][key].access_fault = 1'b0;
      end
    endfunction

    // Move a 4 KiB page to a fresh frame and clear the old one
    function bit move_page(u64_t vaddr, sq_tb_memory mem);
      u64_t old_paddr;
      u64_t key = vaddr >> 12;
      if (!translate || !leaves[0].exists(key)) return 0;
      old_paddr = leaves[0][key].paddr;
      leaves[0][key].paddr = new_frame(SqPage4K);
      mem.copy_page(old_paddr, leaves[0][key].paddr, 1);
      return 1;
    endfunction
  endclass

  // Expected decode of one instruction or fused pair
  typedef struct {
    sq_uop_class_e cls;
    sq_exc_e exc;
    logic [31:0] insn;
    logic [2:0] len_hw;
    logic [31:0] imm;
    bit rd_valid;
    bit rd_fp;
    bit rs1_valid;
    bit rs1_fp;
    bit rs2_valid;
    bit rs2_fp;
    bit rs3_valid;
    bit check_imm;
    bit check_regs;
  } sq_tb_expect_t;

  function automatic logic [31:0] sq_tb_sext12(logic [11:0] value);
    return {{20{value[11]}}, value};
  endfunction

  // RVC to its 32-bit equivalent; returns 0 for a reserved or illegal encoding
  function automatic bit sq_tb_rvc_expand(input logic [15:0] c, output logic [31:0] x);
    logic [ 4:0] rd;
    logic [ 4:0] rs2;
    logic [ 4:0] rdp;
    logic [ 4:0] rs1p;
    logic [11:0] imm12;
    logic [20:0] jimm;
    logic [12:0] bimm;
    logic [11:0] uimm;
    rd = c[11:7];
    rs2 = c[6:2];
    rdp = {2'b01, c[4:2]};
    rs1p = {2'b01, c[9:7]};
    x = '0;
    case ({
      c[1:0], c[15:13]
    })
      // quadrant 0
      5'b00_000: begin
        uimm = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
        if (uimm == 0) return 0;
        x = {uimm, 5'd2, 3'b000, rdp, 7'b0010011};
      end
      5'b00_001: begin
        uimm = {4'b0, c[6:5], c[12:10], 3'b000};
        x = {uimm, rs1p, 3'b011, rdp, 7'b0000111};
      end
      5'b00_010: begin
        uimm = {5'b0, c[5], c[12:10], c[6], 2'b00};
        x = {uimm, rs1p, 3'b010, rdp, 7'b0000011};
      end
      5'b00_011: begin
        uimm = {4'b0, c[6:5], c[12:10], 3'b000};
        x = {uimm, rs1p, 3'b011, rdp, 7'b0000011};
      end
      5'b00_101: begin
        uimm = {4'b0, c[6:5], c[12:10], 3'b000};
        x = {uimm[11:5], rdp, rs1p, 3'b011, uimm[4:0], 7'b0100111};
      end
      5'b00_110: begin
        uimm = {5'b0, c[5], c[12:10], c[6], 2'b00};
        x = {uimm[11:5], rdp, rs1p, 3'b010, uimm[4:0], 7'b0100011};
      end
      5'b00_111: begin
        uimm = {4'b0, c[6:5], c[12:10], 3'b000};
        x = {uimm[11:5], rdp, rs1p, 3'b011, uimm[4:0], 7'b0100011};
      end
      // quadrant 1
      5'b01_000: begin
        imm12 = {{7{c[12]}}, c[6:2]};
        x = {imm12, rd, 3'b000, rd, 7'b0010011};
      end
      5'b01_001: begin
        if (rd == 0) return 0;
        imm12 = {{7{c[12]}}, c[6:2]};
        x = {imm12, rd, 3'b000, rd, 7'b0011011};
      end
      5'b01_010: begin
        imm12 = {{7{c[12]}}, c[6:2]};
        x = {imm12, 5'd0, 3'b000, rd, 7'b0010011};
      end
      5'b01_011: begin
        if (rd == 2) begin
          imm12 = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
          if (imm12 == 0) return 0;
          x = {imm12, 5'd2, 3'b000, 5'd2, 7'b0010011};
        end else begin
          if ({c[12], c[6:2]} == 0) return 0;
          x = {{15{c[12]}}, c[6:2], rd, 7'b0110111};
        end
      end
      5'b01_100: begin
        case (c[11:10])
          2'b00: x = {6'b000000, c[12], c[6:2], rs1p, 3'b101, rs1p, 7'b0010011};
          2'b01: x = {6'b010000, c[12], c[6:2], rs1p, 3'b101, rs1p, 7'b0010011};
          2'b10: begin
            imm12 = {{7{c[12]}}, c[6:2]};
            x = {imm12, rs1p, 3'b111, rs1p, 7'b0010011};
          end
          default: begin
            case ({
              c[12], c[6:5]
            })
              3'b000:  x = {7'b0100000, rdp, rs1p, 3'b000, rs1p, 7'b0110011};
              3'b001:  x = {7'b0000000, rdp, rs1p, 3'b100, rs1p, 7'b0110011};
              3'b010:  x = {7'b0000000, rdp, rs1p, 3'b110, rs1p, 7'b0110011};
              3'b011:  x = {7'b0000000, rdp, rs1p, 3'b111, rs1p, 7'b0110011};
              3'b100:  x = {7'b0100000, rdp, rs1p, 3'b000, rs1p, 7'b0111011};
              3'b101:  x = {7'b0000000, rdp, rs1p, 3'b000, rs1p, 7'b0111011};
              default: return 0;
            endcase
          end
        endcase
      end
      5'b01_101: begin
        jimm = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
        x = {jimm[20], jimm[10:1], jimm[11], jimm[19:12], 5'd0, 7'b1101111};
      end
      5'b01_110, 5'b01_111: begin
        bimm = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
        x = {bimm[12], bimm[10:5], 5'd0, rs1p, 2'b00, c[13], bimm[4:1], bimm[11], 7'b1100011};
      end
      // quadrant 2
      5'b10_000: x = {6'b000000, c[12], c[6:2], rd, 3'b001, rd, 7'b0010011};
      5'b10_001: begin
        uimm = {3'b0, c[4:2], c[12], c[6:5], 3'b000};
        x = {uimm, 5'd2, 3'b011, rd, 7'b0000111};
      end
      5'b10_010: begin
        if (rd == 0) return 0;
        uimm = {4'b0, c[3:2], c[12], c[6:4], 2'b00};
        x = {uimm, 5'd2, 3'b010, rd, 7'b0000011};
      end
      5'b10_011: begin
        if (rd == 0) return 0;
        uimm = {3'b0, c[4:2], c[12], c[6:5], 3'b000};
        x = {uimm, 5'd2, 3'b011, rd, 7'b0000011};
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (rs2 == 0) begin
            if (rd == 0) return 0;
            x = {12'd0, rd, 3'b000, 5'd0, 7'b1100111};
          end else begin
            x = {7'b0, rs2, 5'd0, 3'b000, rd, 7'b0110011};
          end
        end else begin
          if (rd == 0 && rs2 == 0) x = 32'h0010_0073;
          else if (rs2 == 0) x = {12'd0, rd, 3'b000, 5'd1, 7'b1100111};
          else x = {7'b0, rs2, rd, 3'b000, rd, 7'b0110011};
        end
      end
      5'b10_101: begin
        uimm = {3'b0, c[9:7], c[12:10], 3'b000};
        x = {uimm[11:5], rs2, 5'd2, 3'b011, uimm[4:0], 7'b0100111};
      end
      5'b10_110: begin
        uimm = {4'b0, c[8:7], c[12:9], 2'b00};
        x = {uimm[11:5], rs2, 5'd2, 3'b010, uimm[4:0], 7'b0100011};
      end
      5'b10_111: begin
        uimm = {3'b0, c[9:7], c[12:10], 3'b000};
        x = {uimm[11:5], rs2, 5'd2, 3'b011, uimm[4:0], 7'b0100011};
      end
      default:   return 0;
    endcase
    return 1;
  endfunction

  function automatic sq_tb_expect_t sq_tb_blank();
    sq_tb_expect_t e;
    e.cls = SqUopAlu;
    e.exc = SqExcNone;
    e.insn = 0;
    e.len_hw = 0;
    e.imm = 0;
    e.rd_valid = 0;
    e.rd_fp = 0;
    e.rs1_valid = 0;
    e.rs1_fp = 0;
    e.rs2_valid = 0;
    e.rs2_fp = 0;
    e.rs3_valid = 0;
    e.check_imm = 0;
    e.check_regs = 0;
    return e;
  endfunction

  function automatic sq_tb_expect_t sq_tb_illegal(logic [31:0] raw, bit rvc);
    sq_tb_expect_t e;
    e = sq_tb_blank();
    e.cls = SqUopException;
    e.exc = SqExcIllegal;
    e.insn = rvc ? {16'd0, raw[15:0]} : raw;
    e.len_hw = rvc ? 3'd1 : 3'd2;
    return e;
  endfunction

  // RV64GC decode of a 32-bit encoding into the expected micro-op fields
  function automatic sq_tb_expect_t sq_tb_decode32(logic [31:0] x);
    sq_tb_expect_t e;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [4:0] funct5;
    logic [1:0] fmt;
    logic [31:0] imm_i;
    logic [31:0] imm_s;
    logic [31:0] imm_b;
    logic [31:0] imm_u;
    logic [31:0] imm_j;
    bit ok;
    opcode = x[6:0];
    funct3 = x[14:12];
    funct7 = x[31:25];
    rd = x[11:7];
    rs1 = x[19:15];
    rs2 = x[24:20];
    funct5 = x[31:27];
    fmt = x[26:25];
    imm_i = sq_tb_sext12(x[31:20]);
    imm_s = sq_tb_sext12({x[31:25], x[11:7]});
    imm_b = {{20{x[31]}}, x[7], x[30:25], x[11:8], 1'b0};
    imm_u = {x[31:12], 12'd0};
    imm_j = {{12{x[31]}}, x[19:12], x[20], x[30:21], 1'b0};
    e = sq_tb_blank();
    e.insn = x;
    e.len_hw = 3'd2;
    e.exc = SqExcNone;
    e.check_imm = 1;
    e.check_regs = 1;
    ok = 1;
    case (opcode)
      7'b0110111, 7'b0010111: begin
        e.cls = SqUopAlu;
        e.rd_valid = 1;
        e.imm = imm_u;
      end
      7'b1101111: begin
        e.cls = SqUopJal;
        e.rd_valid = 1;
        e.imm = imm_j;
      end
      7'b1100111: begin
        ok = (funct3 == 0);
        e.cls = SqUopJalr;
        e.rd_valid = 1;
        e.rs1_valid = 1;
        e.imm = imm_i;
      end
      7'b1100011: begin
        ok = (funct3 != 3'b010) && (funct3 != 3'b011);
        e.cls = SqUopBranch;
        e.rs1_valid = 1;
        e.rs2_valid = 1;
        e.imm = imm_b;
      end
      7'b0000011: begin
        ok = (funct3 != 3'b111);
        e.cls = SqUopLoad;
        e.rd_valid = 1;
        e.rs1_valid = 1;
        e.imm = imm_i;
      end
      7'b0100011: begin
        ok = (funct3[2] == 0);
        e.cls = SqUopStore;
        e.rs1_valid = 1;
        e.rs2_valid = 1;
        e.imm = imm_s;
      end
      7'b0010011: begin
        e.cls = SqUopAlu;
        e.rd_valid = 1;
        e.rs1_valid = 1;
        e.imm = imm_i;
        if (funct3 == 3'b001) begin
          ok = (x[31:26] == 6'b000000);
          e.imm = {26'd0, x[25:20]};
        end else if (funct3 == 3'b101) begin
          ok = (x[31:26] == 6'b000000) || (x[31:26] == 6'b010000);
          e.imm = {26'd0, x[25:20]};
        end
      end
      7'b0011011: begin
        e.cls = SqUopAlu;
        e.rd_valid = 1;
        e.rs1_valid = 1;
        e.imm = imm_i;
        if (funct3 == 3'b001) begin
          ok = (funct7 == 7'b0000000);
          e.imm = {27'd0, x[24:20]};
        end else if (funct3 == 3'b101) begin
          ok = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
          e.imm = {27'd0, x[24:20]};
        end else begin
          ok = (funct3 == 3'b000);
        end
      end
      7'b0110011, 7'b0111011: begin
        e.rd_valid = 1;
        e.rs1_valid = 1;
        e.rs2_valid = 1;
        e.imm = 0;
        if (funct7 == 7'b0000001) begin
          e.cls = funct3[2] ? SqUopDiv : SqUopMul;
          if (opcode == 7'b0111011) ok = (funct3 == 3'b000) || funct3[2];
        end else begin
          e.cls = SqUopAlu;
          if (opcode == 7'b0110011) begin
            ok = (funct7 == 7'b0000000) ||
                ((funct7 == 7'b0100000) && (funct3 == 3'b000 || funct3 == 3'b101));
          end else begin
            ok = ((funct7 == 7'b0000000) &&
                  (funct3 == 3'b000 || funct3 == 3'b001 || funct3 == 3'b101)) ||
                ((funct7 == 7'b0100000) && (funct3 == 3'b000 || funct3 == 3'b101));
          end
        end
      end
      7'b0001111: begin
        ok = (funct3 == 3'b000) || (funct3 == 3'b001);
        e.cls = (funct3 == 3'b001) ? SqUopFenceI : SqUopFence;
        // Reserved fields of the fences: leave their register bits and immediate open
        e.check_imm = 0;
        e.check_regs = 0;
      end
      7'b1110011: begin
        if (funct3 == 3'b000) begin
          e.cls = SqUopSystem;
          e.imm = 0;
          if (funct7 == 7'b0001001 && rd == 0) begin
            e.rs1_valid = 1;
            e.rs2_valid = 1;
          end else begin
            ok = (x == 32'h0000_0073) || (x == 32'h0010_0073) || (x == 32'h3020_0073) ||
                (x == 32'h1020_0073) || (x == 32'h1050_0073);
          end
        end else if (funct3 == 3'b100) begin
          ok = 0;
        end else begin
          e.cls = SqUopCsr;
          e.rd_valid = 1;
          e.rs1_valid = !funct3[2];
          e.imm = funct3[2] ? {27'd0, rs1} : 32'd0;
        end
      end
      7'b0101111: begin
        e.cls = SqUopAmo;
        e.rd_valid = 1;
        e.rs1_valid = 1;
        e.rs2_valid = (funct5 != 5'b00010);
        e.imm = 0;
        ok = (funct3 == 3'b010 || funct3 == 3'b011) &&
            (funct5 inside {5'b00010, 5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000,
                            5'b10000, 5'b10100, 5'b11000, 5'b11100}) &&
            !(funct5 == 5'b00010 && rs2 != 0);
      end
      7'b0000111: begin
        ok = (funct3 == 3'b010) || (funct3 == 3'b011);
        e.cls = SqUopFpLoad;
        e.rd_valid = 1;
        e.rd_fp = 1;
        e.rs1_valid = 1;
        e.imm = imm_i;
      end
      7'b0100111: begin
        ok = (funct3 == 3'b010) || (funct3 == 3'b011);
        e.cls = SqUopFpStore;
        e.rs1_valid = 1;
        e.rs2_valid = 1;
        e.rs2_fp = 1;
        e.imm = imm_s;
      end
      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111: begin
        ok = (fmt == 2'b00) || (fmt == 2'b01);
        e.cls = SqUopFpFma;
        e.rd_valid = 1;
        e.rd_fp = 1;
        e.rs1_valid = 1;
        e.rs1_fp = 1;
        e.rs2_valid = 1;
        e.rs2_fp = 1;
        e.rs3_valid = 1;
        e.imm = 0;
      end
      7'b1010011: begin
        e.cls = SqUopFp;
        e.imm = 0;
        e.rd_valid = 1;
        e.rs1_valid = 1;
        ok = (fmt == 2'b00) || (fmt == 2'b01);
        case (funct5)
          5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
            e.rd_fp = 1;
            e.rs1_fp = 1;
            e.rs2_valid = 1;
            e.rs2_fp = 1;
          end
          5'b01011: begin
            e.rd_fp = 1;
            e.rs1_fp = 1;
            ok = ok && (rs2 == 0);
          end
          5'b00100: begin
            e.rd_fp = 1;
            e.rs1_fp = 1;
            e.rs2_valid = 1;
            e.rs2_fp = 1;
            ok = ok && (funct3 <= 3'b010);
          end
          5'b00101: begin
            e.rd_fp = 1;
            e.rs1_fp = 1;
            e.rs2_valid = 1;
            e.rs2_fp = 1;
            ok = ok && (funct3 <= 3'b001);
          end
          5'b01000: begin
            e.rd_fp = 1;
            e.rs1_fp = 1;
            ok = ((fmt == 2'b00) && (rs2 == 5'd1)) || ((fmt == 2'b01) && (rs2 == 5'd0));
          end
          5'b10100: begin
            e.rs1_fp = 1;
            e.rs2_valid = 1;
            e.rs2_fp = 1;
            e.rd_valid = (rd != 0);
            ok = ok && (funct3 <= 3'b010);
          end
          5'b11100: begin
            e.rs1_fp = 1;
            e.rd_valid = (rd != 0);
            ok = ok && (rs2 == 0) && (funct3 <= 3'b001);
          end
          5'b11000: begin
            e.rs1_fp = 1;
            e.rd_valid = (rd != 0);
            ok = ok && (rs2 <= 5'd3);
          end
          5'b11010: begin
            e.rd_fp = 1;
            ok = ok && (rs2 <= 5'd3);
          end
          5'b11110: begin
            e.rd_fp = 1;
            ok = ok && (rs2 == 0) && (funct3 == 3'b000);
          end
          default: ok = 0;
        endcase
      end
      default: ok = 0;
    endcase
    if (!e.rd_fp && rd == 0) e.rd_valid = 0;
    if (!ok) return sq_tb_illegal(x, 0);
    return e;
  endfunction

  function automatic sq_tb_expect_t sq_tb_expect(int unsigned raw, bit rvc);
    logic [31:0] expanded;
    sq_tb_expect_t e;
    if (!rvc) return sq_tb_decode32(raw);
    if (!sq_tb_rvc_expand(raw[15:0], expanded)) return sq_tb_illegal(raw, 1);
    e = sq_tb_decode32(expanded);
    if (e.cls == SqUopException) return sq_tb_illegal(raw, 1);
    e.len_hw = 3'd1;
    return e;
  endfunction

  // Fusion of lui/addi and auipc/jalr; returns 0 when the pair does not fuse
  function automatic bit sq_tb_fuse(int unsigned first_raw, bit first_rvc, int unsigned second_raw,
                                    bit second_rvc, output sq_tb_expect_t e);
    sq_tb_expect_t first;
    sq_tb_expect_t second;
    logic [31:0] a;
    logic [31:0] b;
    first = sq_tb_expect(first_raw, first_rvc);
    second = sq_tb_expect(second_raw, second_rvc);
    a = first.insn;
    b = second.insn;
    e = first;
    if (first.cls == SqUopException || second.cls == SqUopException) return 0;
    if (a[11:7] == 0 || b[11:7] != a[11:7] || b[19:15] != a[11:7] || b[14:12] != 3'b000) return 0;
    e.len_hw = first.len_hw + second.len_hw;
    e.check_regs = 0;
    e.rd_valid = 1;
    if (a[6:0] == 7'b0110111 && b[6:0] == 7'b0010011) begin
      e.cls = SqUopFusedLi;
      e.imm = first.imm + second.imm;
      return 1;
    end
    if (a[6:0] == 7'b0010111 && b[6:0] == 7'b1100111) begin
      e.cls = SqUopFusedCall;
      e.imm = first.imm + second.imm;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit sq_tb_is_cfi(sq_uop_class_e cls);
    return cls inside {SqUopBranch, SqUopJal, SqUopJalr, SqUopFusedCall};
  endfunction

  function automatic bit sq_tb_serializes(sq_uop_class_e cls);
    return cls inside {SqUopSystem, SqUopCsr, SqUopFence, SqUopFenceI};
  endfunction

  // Shared run state, one copy per simulation
  sq_tb_knobs knobs;
  sq_tb_trace trace;
  sq_tb_memory memory;
  sq_tb_pagemap pagemap;
  u64_t image[u64_t];
  u64_t touched_pages[$];
  u64_t code_lines[u64_t][$];
  int unsigned error_count;

  // CTRL as the design holds it: all ones after reset, then every value that the register driver
  // writes. The allocation monitor records the value under which each FTQ entry was allocated, so
  // the reference model follows a mid-run write block by block. A netlist run has no monitor and
  // takes the value at commit.
  localparam int unsigned CtrlReset = 'h3ff;
  int unsigned ctrl_now = CtrlReset;
  bit ctrl_watched = 1'b0;
  int unsigned ctrl_at_allocation[1 << FtqIdxBits];

  function automatic int unsigned sq_tb_block_ctrl(int idx);
    return ctrl_watched ? ctrl_at_allocation[idx] : ctrl_now;
  endfunction

  function automatic void sq_tb_error(string message);
    error_count++;
    // Reported without $error so that the run goes on to its summary; the end of the test fails
    $display("SQ-TB ERROR at %0t: %s", $time, message);
    if (error_count >= knobs.max_errors) $fatal(1, "SQ-TB: too many errors");
  endfunction

  // A row's +known_miss=LIMIT[,LIMIT...] names the limits that it misses for a reason given in the
  // known-issues list (penalty, delivery, model, gshare). Such a miss is reported as KNOWN and does
  // not fail the row, while every other check keeps failing it.
  int unsigned known_miss_count;
  string known_missed[$];

  function automatic bit sq_tb_miss_known(string limit);
    string list;
    if (!$value$plusargs("known_miss=%s", list)) return 1'b0;
    list = {",", list, ","};
    for (int i = 0; i + limit.len() + 2 <= list.len(); i++) begin
      if (list.substr(i, i + limit.len() + 1) == {",", limit, ","}) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void sq_tb_limit_miss(string limit, string message);
    if (!sq_tb_miss_known(limit)) begin
      sq_tb_error({"[", limit, "] ", message});
      return;
    end
    known_miss_count++;
    if (!(limit inside {known_missed})) known_missed.push_back(limit);
    $display("SQ-TB KNOWN %s at %0t: %s", limit, $time, message);
  endfunction

  function automatic bit sq_tb_load_image(string path);
    int   fd;
    int   code;
    u64_t addr;
    u64_t data;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h", addr, data);
      if (code != 2) break;
      image[addr>>3] = data;
    end
    $fclose(fd);
    return 1;
  endfunction

  // Pages that must be mapped: program image, fetched code, stored data and the trap stub
  function automatic void sq_tb_collect_pages();
    bit seen[u64_t];
    foreach (image[vword]) seen[(vword<<3)>>12] = 1;
    foreach (trace.insns[i]) seen[trace.insns[i].pc>>12] = 1;
    foreach (trace.insns[i]) seen[(trace.insns[i].pc+2)>>12] = 1;
    foreach (trace.stores[i]) seen[trace.stores[i].addr>>12] = 1;
    seen[trace.end_pc>>12] = 1;
    seen[StubPc>>12] = 1;
    touched_pages.delete();
    foreach (seen[page]) touched_pages.push_back(page);
    seen.delete();
    foreach (trace.insns[i]) seen[trace.insns[i].pc>>6] = 1;
    foreach (seen[line]) code_lines[line>>6].push_back(line);
  endfunction

  function automatic void sq_tb_place_stub();
    // mret, then jumps to self that only the wrong path ever fetches
    image[StubPc>>3] = {32'(JumpSelf), 32'(MretInsn)};
    for (int unsigned i = 1; i < 8; i++) image[(StubPc>>3)+i] = {32'(JumpSelf), 32'(JumpSelf)};
  endfunction

  // Shared state is built by whichever process needs it first
  function automatic void sq_tb_setup();
    if (knobs != null) return;
    knobs = new();
    trace = new();
    memory = new();
    pagemap = new();
    error_count = 0;
    if (!trace.load(knobs.trace_file)) $fatal(1, "SQ-TB: cannot read trace %s", knobs.trace_file);
    if (!sq_tb_load_image(knobs.image_file))
      $fatal(1, "SQ-TB: cannot read image %s", knobs.image_file);
    sq_tb_place_stub();
    sq_tb_collect_pages();
  endfunction

endpackage
