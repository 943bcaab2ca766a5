// F4 decoder testbench with its own table-driven RV64GC reference decoder
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned Cycles = 30000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Width = Cfg.DecodeWidth;
  localparam int unsigned Entries = Cfg.FtqEntries;
  localparam int Halfwords = Cfg.FetchBytes / 2;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic [Width-1:0] inst_valid_i;
  sq_inst_t [Width-1:0] inst_i;
  logic inst_ready_o;
  sq_redirect_t redirect_i;
  sq_ftq_idx_t ftq_head_i;
  logic [Width-1:0] uop_valid_o;
  sq_uop_t [Width-1:0] uop_o;
  logic uop_ready_i;

  sq_decode #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inst_valid_i(inst_valid_i),
      .inst_i      (inst_i),
      .inst_ready_o(inst_ready_o),
      .redirect_i  (redirect_i),
      .ftq_head_i  (ftq_head_i),
      .uop_valid_o (uop_valid_o),
      .uop_o       (uop_o),
      .uop_ready_i (uop_ready_i)
  );

  always #5 clk_i = ~clk_i;

  // Reference encoding table
  typedef enum int {
    FmtNone,
    FmtI,
    FmtS,
    FmtB,
    FmtU,
    FmtJ,
    FmtShamt,
    FmtUimm
  } fmt_e;

  typedef enum int {
    RegNone,
    RegX,
    RegF
  } reg_e;

  typedef struct {
    string name;
    logic [31:0] mask;
    logic [31:0] match;
    sq_uop_class_e cls;
    fmt_e fmt;
    reg_e rd;
    reg_e rs1;
    reg_e rs2;
    bit rs3;
    bit rm;
  } op_t;

  op_t ops[$];
  int op_hits[];

  function automatic void add(string name, string pattern, sq_uop_class_e cls, fmt_e fmt, reg_e rd,
                              reg_e rs1, reg_e rs2, bit rs3 = 1'b0, bit rm = 1'b0);
    op_t op;
    int  position;
    op.name  = name;
    op.mask  = '0;
    op.match = '0;
    position = 31;
    for (int i = 0; i < pattern.len(); i++) begin
      if (pattern[i] == " ") continue;
      if (position < 0) $fatal(1, "pattern of %s is too long", name);
      if (pattern[i] != "-") begin
        op.mask[position]  = 1'b1;
        op.match[position] = pattern[i] == "1";
      end
      position--;
    end
    if (position != -1) $fatal(1, "pattern of %s is too short", name);
    op.cls = cls;
    op.fmt = fmt;
    op.rd  = rd;
    op.rs1 = rs1;
    op.rs2 = rs2;
    op.rs3 = rs3;
    op.rm  = rm;
    ops.push_back(op);
  endfunction

  // Fields: funct7 rs2 rs1 funct3 rd opcode
  function automatic void build_table();
    string branch_f3[6] = '{"000", "001", "100", "101", "110", "111"};
    string load_f3[7] = '{"000", "001", "010", "011", "100", "101", "110"};
    string alu_f3[6] = '{"000", "010", "011", "100", "110", "111"};
    string amo_f5[9] = '{
        "00011",
        "00001",
        "00000",
        "00100",
        "01100",
        "01000",
        "10000",
        "10100",
        "11000"
    };
    string fma_op[4] = '{"1000011", "1000111", "1001011", "1001111"};
    string fmt[2] = '{"00", "01"};

    add("lui", "------- ----- ----- --- ----- 0110111", SqUopAlu, FmtU, RegX, RegNone, RegNone);
    add("auipc", "------- ----- ----- --- ----- 0010111", SqUopAlu, FmtU, RegX, RegNone, RegNone);
    add("jal", "------- ----- ----- --- ----- 1101111", SqUopJal, FmtJ, RegX, RegNone, RegNone);
    add("jalr", "------- ----- ----- 000 ----- 1100111", SqUopJalr, FmtI, RegX, RegX, RegNone);
    foreach (branch_f3[i])
    add($sformatf("branch%0d", i), {"------- ----- ----- ", branch_f3[i], " ----- 1100011"},
        SqUopBranch, FmtB, RegNone, RegX, RegX);
    foreach (load_f3[i])
    add($sformatf("load%0d", i), {"------- ----- ----- ", load_f3[i], " ----- 0000011"}, SqUopLoad,
        FmtI, RegX, RegX, RegNone);
    for (int i = 0; i < 4; i++)
    add($sformatf("store%0d", i), $sformatf("------- ----- ----- 0%02b ----- 0100011", i),
        SqUopStore, FmtS, RegNone, RegX, RegX);
    add("addi", "------- ----- ----- 000 ----- 0010011", SqUopAlu, FmtI, RegX, RegX, RegNone);
    foreach (alu_f3[i])
    if (i > 0)
      add($sformatf("opimm%0d", i), {"------- ----- ----- ", alu_f3[i], " ----- 0010011"}, SqUopAlu,
          FmtI, RegX, RegX, RegNone);
    add("slli", "000000- ----- ----- 001 ----- 0010011", SqUopAlu, FmtShamt, RegX, RegX, RegNone);
    add("srli", "000000- ----- ----- 101 ----- 0010011", SqUopAlu, FmtShamt, RegX, RegX, RegNone);
    add("srai", "010000- ----- ----- 101 ----- 0010011", SqUopAlu, FmtShamt, RegX, RegX, RegNone);
    for (int i = 0; i < 8; i++)
    add($sformatf("op%0d", i), {"0000000 ----- ----- ", $sformatf("%03b", i), " ----- 0110011"},
        SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("sub", "0100000 ----- ----- 000 ----- 0110011", SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("sra", "0100000 ----- ----- 101 ----- 0110011", SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("addiw", "------- ----- ----- 000 ----- 0011011", SqUopAlu, FmtI, RegX, RegX, RegNone);
    add("slliw", "0000000 ----- ----- 001 ----- 0011011", SqUopAlu, FmtShamt, RegX, RegX, RegNone);
    add("srliw", "0000000 ----- ----- 101 ----- 0011011", SqUopAlu, FmtShamt, RegX, RegX, RegNone);
    add("sraiw", "0100000 ----- ----- 101 ----- 0011011", SqUopAlu, FmtShamt, RegX, RegX, RegNone);
    add("addw", "0000000 ----- ----- 000 ----- 0111011", SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("subw", "0100000 ----- ----- 000 ----- 0111011", SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("sllw", "0000000 ----- ----- 001 ----- 0111011", SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("srlw", "0000000 ----- ----- 101 ----- 0111011", SqUopAlu, FmtNone, RegX, RegX, RegX);
    add("sraw", "0100000 ----- ----- 101 ----- 0111011", SqUopAlu, FmtNone, RegX, RegX, RegX);

    // M
    for (int i = 0; i < 8; i++)
    add($sformatf("muldiv%0d", i), {"0000001 ----- ----- ", $sformatf("%03b", i), " ----- 0110011"},
        (i < 4) ? SqUopMul : SqUopDiv, FmtNone, RegX, RegX, RegX);
    add("mulw", "0000001 ----- ----- 000 ----- 0111011", SqUopMul, FmtNone, RegX, RegX, RegX);
    for (int i = 4; i < 8; i++)
    add($sformatf("divw%0d", i), {"0000001 ----- ----- ", $sformatf("%03b", i), " ----- 0111011"},
        SqUopDiv, FmtNone, RegX, RegX, RegX);

    // A
    for (int width = 2; width < 4; width++) begin
      string f3;
      f3 = $sformatf("%03b", width);
      add($sformatf("lr%0d", width), {"00010-- 00000 ----- ", f3, " ----- 0101111"}, SqUopAmo,
          FmtNone, RegX, RegX, RegNone);
      foreach (amo_f5[i])
      add($sformatf("amo%0d_%0d", width, i), {amo_f5[i], "-- ----- ----- ", f3, " ----- 0101111"},
          SqUopAmo, FmtNone, RegX, RegX, RegX);
      add($sformatf("amomaxu%0d", width), {"11100-- ----- ----- ", f3, " ----- 0101111"}, SqUopAmo,
          FmtNone, RegX, RegX, RegX);
    end

    // Fences and system
    add("fence", "------- ----- ----- 000 ----- 0001111", SqUopFence, FmtNone, RegNone, RegNone,
        RegNone);
    add("fence.i", "------- ----- ----- 001 ----- 0001111", SqUopFenceI, FmtNone, RegNone, RegNone,
        RegNone);
    add("ecall", "0000000 00000 00000 000 00000 1110011", SqUopSystem, FmtNone, RegNone, RegNone,
        RegNone);
    add("ebreak", "0000000 00001 00000 000 00000 1110011", SqUopSystem, FmtNone, RegNone, RegNone,
        RegNone);
    add("sret", "0001000 00010 00000 000 00000 1110011", SqUopSystem, FmtNone, RegNone, RegNone,
        RegNone);
    add("mret", "0011000 00010 00000 000 00000 1110011", SqUopSystem, FmtNone, RegNone, RegNone,
        RegNone);
    add("wfi", "0001000 00101 00000 000 00000 1110011", SqUopSystem, FmtNone, RegNone, RegNone,
        RegNone);
    add("sfence.vma", "0001001 ----- ----- 000 00000 1110011", SqUopSystem, FmtNone, RegNone, RegX,
        RegX);
    for (int i = 1; i < 4; i++)
    add($sformatf("csr%0d", i), {"------- ----- ----- ", $sformatf("%03b", i), " ----- 1110011"},
        SqUopCsr, FmtNone, RegX, RegX, RegNone);
    for (int i = 5; i < 8; i++)
    add($sformatf("csri%0d", i), {"------- ----- ----- ", $sformatf("%03b", i), " ----- 1110011"},
        SqUopCsr, FmtUimm, RegX, RegNone, RegNone);

    // F and D
    add("flw", "------- ----- ----- 010 ----- 0000111", SqUopFpLoad, FmtI, RegF, RegX, RegNone);
    add("fld", "------- ----- ----- 011 ----- 0000111", SqUopFpLoad, FmtI, RegF, RegX, RegNone);
    add("fsw", "------- ----- ----- 010 ----- 0100111", SqUopFpStore, FmtS, RegNone, RegX, RegF);
    add("fsd", "------- ----- ----- 011 ----- 0100111", SqUopFpStore, FmtS, RegNone, RegX, RegF);
    foreach (fmt[f]) begin
      foreach (fma_op[i])
      add($sformatf("fma%0d_%0d", f, i), {"-----", fmt[f], " ----- ----- --- ----- ", fma_op[i]},
          SqUopFpFma, FmtNone, RegF, RegF, RegF, 1'b1, 1'b1);
      add($sformatf("fadd%0d", f), {"00000", fmt[f], " ----- ----- --- ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegF, 1'b0, 1'b1);
      add($sformatf("fsub%0d", f), {"00001", fmt[f], " ----- ----- --- ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegF, 1'b0, 1'b1);
      add($sformatf("fmul%0d", f), {"00010", fmt[f], " ----- ----- --- ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegF, 1'b0, 1'b1);
      add($sformatf("fdiv%0d", f), {"00011", fmt[f], " ----- ----- --- ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegF, 1'b0, 1'b1);
      add($sformatf("fsqrt%0d", f), {"01011", fmt[f], " 00000 ----- --- ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegNone, 1'b0, 1'b1);
      for (int i = 0; i < 3; i++)
      add($sformatf("fsgnj%0d_%0d", f, i), {
          "00100", fmt[f], " ----- ----- ", $sformatf("%03b", i), " ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegF);
      for (int i = 0; i < 2; i++)
      add($sformatf("fminmax%0d_%0d", f, i), {
          "00101", fmt[f], " ----- ----- ", $sformatf("%03b", i), " ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegF, RegF);
      for (int i = 0; i < 3; i++)
      add($sformatf("fcmp%0d_%0d", f, i), {
          "10100", fmt[f], " ----- ----- ", $sformatf("%03b", i), " ----- 1010011"}, SqUopFp,
          FmtNone, RegX, RegF, RegF);
      add($sformatf("fmvx%0d", f), {"11100", fmt[f], " 00000 ----- 000 ----- 1010011"}, SqUopFp,
          FmtNone, RegX, RegF, RegNone);
      add($sformatf("fclass%0d", f), {"11100", fmt[f], " 00000 ----- 001 ----- 1010011"}, SqUopFp,
          FmtNone, RegX, RegF, RegNone);
      add($sformatf("fmvf%0d", f), {"11110", fmt[f], " 00000 ----- 000 ----- 1010011"}, SqUopFp,
          FmtNone, RegF, RegX, RegNone);
      for (int i = 0; i < 4; i++) begin
        add($sformatf("fcvtx%0d_%0d", f, i), {
            "11000", fmt[f], " 000", $sformatf("%02b", i), " ----- --- ----- 1010011"}, SqUopFp,
            FmtNone, RegX, RegF, RegNone, 1'b0, 1'b1);
        add($sformatf("fcvtf%0d_%0d", f, i), {
            "11010", fmt[f], " 000", $sformatf("%02b", i), " ----- --- ----- 1010011"}, SqUopFp,
            FmtNone, RegF, RegX, RegNone, 1'b0, 1'b1);
      end
    end
    add("fcvt.s.d", "0100000 00001 ----- --- ----- 1010011", SqUopFp, FmtNone, RegF, RegF, RegNone,
        1'b0, 1'b1);
    add("fcvt.d.s", "0100001 00000 ----- --- ----- 1010011", SqUopFp, FmtNone, RegF, RegF, RegNone,
        1'b0, 1'b1);
  endfunction

  // Reference decode of one instruction; which is the table row or -1
  function automatic sq_uop_t ref_decode(input sq_inst_t inst, output int which);
    sq_uop_t uop;
    logic [31:0] b;
    int found;
    b = inst.bits;
    which = -1;
    uop = '0;
    uop.ftq_idx = inst.ftq_idx;
    uop.offset = inst.offset;
    uop.len_hw = inst.rvc ? 3'd1 : 3'd2;
    uop.insn = b;
    if (inst.exc != SqExcNone) begin
      uop.cls = SqUopException;
      uop.exc = inst.exc;
      uop.imm = inst.exc_upper ? 32'd2 : 32'd0;
      return uop;
    end
    found = 0;
    if (!inst.rvc_illegal) begin
      foreach (ops[i]) begin
        if (((b & ops[i].mask) == ops[i].match) &&
            !(ops[i].rm && (b[14:12] == 3'd5 || b[14:12] == 3'd6))) begin
          found++;
          which = i;
        end
      end
    end
    if (found > 1) $fatal(1, "reference table overlaps on %08h", b);
    if (found == 0) begin
      which   = -1;
      uop.cls = SqUopException;
      uop.exc = SqExcIllegal;
      return uop;
    end
    uop.cls = ops[which].cls;
    uop.exc = SqExcNone;
    case (ops[which].fmt)
      FmtI: uop.imm = 32'($signed(b[31:20]));
      FmtS: uop.imm = 32'($signed({b[31:25], b[11:7]}));
      FmtB: uop.imm = 32'($signed({b[31], b[7], b[30:25], b[11:8], 1'b0}));
      FmtU: uop.imm = b & 32'hffff_f000;
      FmtJ: uop.imm = 32'($signed({b[31], b[19:12], b[20], b[30:21], 1'b0}));
      FmtShamt: uop.imm = 32'(b[25:20]);
      FmtUimm: uop.imm = 32'(b[19:15]);
      default: uop.imm = 0;
    endcase
    uop.rd_valid = (ops[which].rd == RegF) || ((ops[which].rd == RegX) && (b[11:7] != 0));
    uop.rd_fp = ops[which].rd == RegF;
    uop.rs1_valid = ops[which].rs1 != RegNone;
    uop.rs1_fp = ops[which].rs1 == RegF;
    uop.rs2_valid = ops[which].rs2 != RegNone;
    uop.rs2_fp = ops[which].rs2 == RegF;
    uop.rs3_valid = ops[which].rs3;
    return uop;
  endfunction

  // Reference fusion of two adjacent instructions
  int fused_li;
  int fused_call;
  int overflow_pairs;
  int split_block_pairs;

  function automatic bit ref_fuse(input sq_inst_t first, input sq_inst_t second,
                                  output sq_uop_t uop);
    sq_uop_t first_uop;
    sq_uop_t second_uop;
    int first_op;
    int second_op;
    bit li;
    bit call;
    longint value;
    first_uop = ref_decode(first, first_op);
    second_uop = ref_decode(second, second_op);
    uop = first_uop;
    if (first_op < 0 || second_op < 0) return 0;
    li   = ops[first_op].name == "lui" && ops[second_op].name == "addi";
    call = ops[first_op].name == "auipc" && ops[second_op].name == "jalr";
    if (!li && !call) return 0;
    if (first.bits[11:7] == 0 || second.bits[11:7] != first.bits[11:7] ||
        second.bits[19:15] != first.bits[11:7])
      return 0;
    if (first.ftq_idx != second.ftq_idx) begin
      split_block_pairs++;
      return 0;
    end
    value = longint'($signed(first_uop.imm)) + longint'($signed(second_uop.imm));
    if (value < -(longint'(1) << 31) || value >= (longint'(1) << 31)) begin
      overflow_pairs++;
      return 0;
    end
    uop.cls = li ? SqUopFusedLi : SqUopFusedCall;
    uop.len_hw = first_uop.len_hw + second_uop.len_hw;
    uop.imm = value[31:0];
    uop.rd_valid = 1'b1;
    uop.rd_fp = 1'b0;
    uop.rs1_valid = 1'b0;
    uop.rs1_fp = 1'b0;
    uop.rs2_valid = 1'b0;
    uop.rs2_fp = 1'b0;
    uop.rs3_valid = 1'b0;
    if (li) fused_li++;
    else fused_call++;
    return 1;
  endfunction

  // Expected output row of an F4 row
  function automatic void ref_row(input logic [Width-1:0] valid, input sq_inst_t inst[Width],
                                  output logic [Width-1:0] out_valid, output sq_uop_t out[Width]);
    int lane;
    int slot;
    int which;
    out_valid = '0;
    foreach (out[i]) out[i] = '0;
    lane = 0;
    slot = 0;
    while (lane < Width && valid[lane]) begin
      sq_uop_t fused;
      if (lane + 1 < Width && valid[lane+1] && ref_fuse(inst[lane], inst[lane+1], fused)) begin
        out[slot] = fused;
        lane += 2;
      end else begin
        out[slot] = ref_decode(inst[lane], which);
        if (which >= 0) op_hits[which]++;
        lane += 1;
      end
      out_valid[slot] = 1'b1;
      slot++;
    end
  endfunction

  // Redirect kill rule
  function automatic bit ref_kill(input sq_redirect_t redirect, input sq_ftq_idx_t head,
                                  input sq_ftq_idx_t idx, input sq_offset_t offset);
    int entry_age;
    int redirect_age;
    if (!redirect.valid) return 0;
    entry_age = (int'(idx) - int'(head) + Entries) % Entries;
    redirect_age = (int'(redirect.ftq_idx) - int'(head) + Entries) % Entries;
    if (redirect.src == SqSrcOverride) return entry_age >= redirect_age;
    if (redirect.src != SqSrcBackend) return 0;
    if (entry_age != redirect_age) return entry_age > redirect_age;
    if (redirect.kind == SqRedirReplay || redirect.kind == SqRedirTrap)
      return int'(offset) >= int'(redirect.offset);
    return int'(offset) > int'(redirect.offset);
  endfunction

  // Instruction stream
  int block;
  int next_offset;
  int head;

  function automatic logic [31:0] rand_legal(output int which);
    logic [31:0] bits;
    which = $urandom_range(0, ops.size() - 1);
    bits  = ($urandom() & ~ops[which].mask) | ops[which].match;
    if (ops[which].rm) begin
      int pick;
      pick = $urandom_range(0, 9);
      bits[14:12] = (pick == 0) ?
          3'd5 : (pick == 1) ? 3'd6 : (pick < 4) ? 3'd7 : 3'($urandom_range(0, 4));
    end
    return bits;
  endfunction

  function automatic logic [31:0] rand_bits();
    int which;
    int pick;
    logic [31:0] bits;
    pick = $urandom_range(0, 99);
    if (pick < 72) return rand_legal(which);
    if (pick < 84) begin
      bits = rand_legal(which);
      bits[$urandom_range(0, 31)] ^= 1'b1;
      return bits;
    end
    bits = $urandom();
    bits[1:0] = 2'b11;
    return bits;
  endfunction

  // Place an instruction at the stream position; a new block starts when the packet is used up
  function automatic sq_inst_t place(input logic [31:0] bits, input bit rvc);
    sq_inst_t inst;
    int length;
    length = rvc ? 1 : 2;
    if (next_offset + length - 1 > Halfwords - 1 || $urandom_range(0, 19) == 0) begin
      block = (block + 1) % Entries;
      next_offset = ($urandom_range(0, 5) == 0) ? -1 : $urandom_range(0, Halfwords / 2);
      length = (next_offset == -1) ? 2 : length;
      if (next_offset == -1) rvc = 1'b0;
    end
    inst = '0;
    inst.ftq_idx = sq_ftq_idx_t'(block);
    inst.offset = sq_offset_t'(next_offset);
    inst.rvc = rvc;
    inst.bits = bits;
    inst.exc = SqExcNone;
    next_offset += length;
    return inst;
  endfunction

  function automatic sq_inst_t rand_inst();
    sq_inst_t inst;
    int pick;
    pick = $urandom_range(0, 99);
    inst = place(rand_bits(), $urandom_range(0, 2) == 0);
    if (pick < 4) begin
      inst.rvc = 1'b1;
      inst.rvc_illegal = 1'b1;
      inst.bits = {16'd0, 16'($urandom())};
    end else if (pick < 8) begin
      inst.exc = ($urandom_range(0, 1) == 0) ? SqExcPageFault : SqExcAccessFault;
      inst.exc_upper = !inst.rvc && $urandom_range(0, 1);
    end
    return inst;
  endfunction

  // A fusion candidate pair, sometimes spoilt on purpose
  function automatic void rand_pair(output sq_inst_t first, output sq_inst_t second);
    bit call;
    logic [4:0] rd;
    logic [19:0] upper;
    logic [11:0] lower;
    int spoil;
    call = $urandom_range(0, 1);
    rd = ($urandom_range(0, 9) == 0) ? 5'd0 : 5'($urandom_range(1, 31));
    upper = ($urandom_range(0, 5) == 0) ?
        20'h80000 : ($urandom_range(0, 5) == 0) ? 20'h7ffff : 20'($urandom());
    lower = 12'($urandom());
    spoil = $urandom_range(0, 11);
    first = place({upper, rd, call ? 7'b0010111 : 7'b0110111}, !call && $urandom_range(0, 2) == 0);
    second = place({lower, rd, 3'b000, rd, call ? 7'b1100111 : 7'b0010011},
                   !call && $urandom_range(0, 2) == 0);
    case (spoil)
      0: second.bits[11:7] ^= 5'($urandom_range(1, 31));
      1: second.bits[19:15] ^= 5'($urandom_range(1, 31));
      2: second.bits[14:12] = 3'($urandom_range(1, 7));
      3: second.bits[6:0] = call ? 7'b0010011 : 7'b1100111;
      4: second.exc = SqExcPageFault;
      5: begin
        second.ftq_idx = sq_ftq_idx_t'((second.ftq_idx + 1) % Entries);
        block = second.ftq_idx;
        next_offset = 2;
        second.offset = 0;
      end
      default: ;
    endcase
  endfunction

  function automatic void rand_row(output logic [Width-1:0] valid, output sq_inst_t row[Width]);
    int count;
    int lane;
    count = $urandom_range(1, Width);
    valid = '0;
    lane  = 0;
    while (lane < count) begin
      if (lane + 1 < count && $urandom_range(0, 3) == 0) begin
        rand_pair(row[lane], row[lane+1]);
        lane += 2;
      end else begin
        row[lane] = rand_inst();
        lane += 1;
      end
    end
    for (int i = 0; i < Width; i++) begin
      valid[i] = i < count;
      if (i >= count) row[i] = $bits(sq_inst_t)'({$urandom(), $urandom()});
    end
  endfunction

  // Directed cases with classes taken from the ISA manual
  typedef struct {
    logic [31:0]   bits;
    sq_uop_class_e cls;
  } directed_t;

  directed_t directed[$];

  function automatic void add_directed();
    directed.push_back('{32'h0000_0073, SqUopSystem});  // ecall
    directed.push_back('{32'h0000_00f3, SqUopException});  // ecall with rd=x1
    directed.push_back('{32'h0010_0073, SqUopSystem});  // ebreak
    directed.push_back('{32'h3020_0073, SqUopSystem});  // mret
    directed.push_back('{32'h1020_0073, SqUopSystem});  // sret
    directed.push_back('{32'h1050_0073, SqUopSystem});  // wfi
    directed.push_back('{32'h1220_8073, SqUopSystem});  // sfence.vma x1, x2
    directed.push_back('{32'h1220_80f3, SqUopException});  // sfence.vma with rd=x1
    directed.push_back('{32'h8330_000f, SqUopFence});  // fence.tso
    directed.push_back('{32'h0ff0_000f, SqUopFence});  // fence iorw, iorw
    directed.push_back('{32'h0000_100f, SqUopFenceI});  // fence.i
    directed.push_back('{32'h0000_200f, SqUopException});  // MISC-MEM funct3 2
    directed.push_back('{32'h03f0_9093, SqUopAlu});  // slli x1, x1, 63
    directed.push_back('{32'h0200_909b, SqUopException});  // slliw with shamt[5] set
    directed.push_back('{32'h4210_d093, SqUopAlu});  // srai x1, x1, 33
    directed.push_back('{32'h8000_d093, SqUopException});  // shift with funct6 100000
    directed.push_back('{32'h0000_0013, SqUopAlu});  // nop
    directed.push_back('{32'h0000_0000, SqUopException});  // all zero
    directed.push_back('{32'hffff_ffff, SqUopException});  // all one
    directed.push_back('{32'h0220_70d3, SqUopFp});  // fadd.d x1, x0, x2, dyn
    directed.push_back('{32'h0220_50d3, SqUopException});  // fadd.d with rm 5
    directed.push_back('{32'h0220_60d3, SqUopException});  // fadd.d with rm 6
    directed.push_back('{32'h0420_00c3, SqUopException});  // fmadd.h
    directed.push_back('{32'h0220_00c3, SqUopFpFma});  // fmadd.d
    directed.push_back('{32'h5810_00d3, SqUopException});  // fsqrt.s with rs2 = 1
    directed.push_back('{32'h4010_00d3, SqUopFp});  // fcvt.s.d
    directed.push_back('{32'h4000_00d3, SqUopException});  // fcvt.s.s
    directed.push_back('{32'he200_00d3, SqUopFp});  // fmv.x.d
    directed.push_back('{32'he400_00d3, SqUopException});  // fmv.x.h
    directed.push_back('{32'h1000_a0af, SqUopAmo});  // lr.w
    directed.push_back('{32'h1010_a0af, SqUopException});  // lr.w with rs2 = 1
    directed.push_back('{32'h0020_c0af, SqUopException});  // amoadd with funct3 4
    directed.push_back('{32'h0000_4073, SqUopException});  // SYSTEM funct3 4
    directed.push_back('{32'h3400_d0f3, SqUopCsr});  // csrrwi x1, mscratch, 1
    directed.push_back('{32'h0200_c0b3, SqUopDiv});  // div
    directed.push_back('{32'h0200_80bb, SqUopMul});  // mulw
    directed.push_back('{32'h0200_90bb, SqUopException});  // mulhw does not exist
    directed.push_back('{32'h0000_70e3, SqUopBranch});  // bgeu
    directed.push_back('{32'h0000_20e3, SqUopException});  // branch funct3 2
    directed.push_back('{32'h0000_70a3, SqUopException});  // store funct3 7
    directed.push_back('{32'h0000_7083, SqUopException});  // load funct3 7
    directed.push_back('{32'h0000_6083, SqUopLoad});  // lwu
    directed.push_back('{32'h0000_10e7, SqUopException});  // jalr funct3 1
    directed.push_back('{32'h0000_001f, SqUopException});  // 48-bit prefix
  endfunction

  // F4 register model
  logic [Width-1:0] model_valid;
  sq_inst_t model_inst[Width];
  logic model_live;

  // Stimulus state
  logic [Width-1:0] pending_valid;
  sq_inst_t pending[Width];
  int directed_index;
  int errors;
  int rows_out;
  int uops_out;
  int held_kills;
  int incoming_kills;
  int resets;
  int reset_cycles;
  int class_seen[32];

  function automatic void new_pending();
    if (directed_index < directed.size()) begin
      pending_valid = '0;
      for (int i = 0; i < Width; i++) begin
        pending[i] = place(32'h0000_0013, 1'b0);
        if (directed_index < directed.size()) begin
          pending[i].bits  = directed[directed_index].bits;
          pending_valid[i] = 1'b1;
          directed_index++;
        end
      end
    end else begin
      rand_row(pending_valid, pending);
    end
  endfunction

  // Oldest block anywhere in the F4 register or the pending row
  function automatic int oldest_block();
    int oldest;
    int oldest_age;
    oldest = block;
    oldest_age = (block - head + Entries) % Entries;
    for (int i = 0; i < Width; i++) begin
      int age;
      if (model_valid[i]) begin
        age = (int'(model_inst[i].ftq_idx) - head + Entries) % Entries;
        if (age < oldest_age) begin
          oldest_age = age;
          oldest = model_inst[i].ftq_idx;
        end
      end
      if (pending_valid[i]) begin
        age = (int'(pending[i].ftq_idx) - head + Entries) % Entries;
        if (age < oldest_age) begin
          oldest_age = age;
          oldest = pending[i].ftq_idx;
        end
      end
    end
    return oldest;
  endfunction

  function automatic sq_redirect_t rand_redirect();
    sq_redirect_t redirect;
    int pick;
    int lane;
    redirect = '0;
    pick = $urandom_range(0, 99);
    if (pick >= 6) return redirect;
    redirect.valid = 1'b1;
    redirect.taken = $urandom_range(0, 1);
    redirect.target = sq_vaddr_t'({$urandom(), $urandom()});
    redirect.kind = sq_redir_kind_e'($urandom_range(0, 3));
    redirect.src = (pick < 3) ? SqSrcBackend : (pick < 5) ? SqSrcOverride : SqSrcPredecode;
    redirect.offset = sq_offset_t'($urandom_range(0, Halfwords) - 1);
    lane = $urandom_range(0, Width - 1);
    if (redirect.src == SqSrcPredecode) begin
      redirect.ftq_idx = sq_ftq_idx_t'(block);
    end else if ($urandom_range(0, 1) && model_valid[lane]) begin
      redirect.ftq_idx = model_inst[lane].ftq_idx;
      if ($urandom_range(0, 1)) redirect.offset = model_inst[lane].offset;
    end else if (pending_valid[lane]) begin
      redirect.ftq_idx = pending[lane].ftq_idx;
      if ($urandom_range(0, 1)) redirect.offset = pending[lane].offset;
    end else begin
      redirect.ftq_idx = sq_ftq_idx_t'(oldest_block());
    end
    return redirect;
  endfunction

  function automatic void restart_stream(input sq_redirect_t redirect);
    if (redirect.src == SqSrcOverride) block = redirect.ftq_idx;
    else block = (int'(redirect.ftq_idx) + 1) % Entries;
    next_offset   = $urandom_range(0, Halfwords / 2);
    pending_valid = '0;
  endfunction

  task automatic check_outputs(output bit accept);
    logic [Width-1:0] exp_valid;
    sq_uop_t exp_uop[Width];
    ref_row(model_valid, model_inst, exp_valid, exp_uop);
    accept = model_live && (!model_valid[0] || uop_ready_i);
    if (inst_ready_o !== accept) begin
      $error("inst_ready_o %b, expected %b", inst_ready_o, accept);
      errors++;
    end
    if (uop_valid_o !== exp_valid) begin
      $error("uop_valid_o %b, expected %b", uop_valid_o, exp_valid);
      errors++;
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (exp_valid[slot] && (uop_o[slot] !== exp_uop[slot])) begin
        $error(
            "lane %0d: insn %08h cls %s imm %08h len %0d regs %b exc %0d, expected insn %08h cls %s imm %08h len %0d regs %b exc %0d",
            slot, uop_o[slot].insn, uop_o[slot].cls.name(), uop_o[slot].imm, uop_o[slot].len_hw, {
            uop_o[slot].rd_valid, uop_o[slot].rd_fp, uop_o[slot].rs1_valid, uop_o[slot].rs1_fp,
            uop_o[slot].rs2_valid, uop_o[slot].rs2_fp, uop_o[slot].rs3_valid}, uop_o[slot].exc,
            exp_uop[slot].insn, exp_uop[slot].cls.name(), exp_uop[slot].imm, exp_uop[slot].len_hw,
            {exp_uop[slot].rd_valid, exp_uop[slot].rd_fp, exp_uop[slot].rs1_valid,
             exp_uop[slot].rs1_fp, exp_uop[slot].rs2_valid, exp_uop[slot].rs2_fp,
             exp_uop[slot].rs3_valid}, exp_uop[slot].exc);
        errors++;
      end
      if (exp_valid[slot] && uop_ready_i) class_seen[exp_uop[slot].cls]++;
    end
    if (uop_ready_i && exp_valid[0]) begin
      rows_out++;
      uops_out += $countones(exp_valid);
    end
  endtask

  // Directed classes are checked on their own, away from the reference table
  task automatic check_directed();
    foreach (directed[i]) begin
      sq_inst_t inst;
      sq_uop_t uop;
      int which;
      inst = '0;
      inst.bits = directed[i].bits;
      uop = ref_decode(inst, which);
      if (uop.cls != directed[i].cls) begin
        $error("reference decodes %08h as %s, the ISA says %s", directed[i].bits, uop.cls.name(),
               directed[i].cls.name());
        errors++;
      end
    end
  endtask

  task automatic enter_reset();
    rst_ni = 1'b0;
    model_valid = '0;
    model_live = 1'b0;
    resets++;
  endtask

  initial begin
    bit accept;
    sq_redirect_t redirect;
    int reset_left;

    build_table();
    op_hits = new[ops.size()];
    add_directed();
    check_directed();
    block = 0;
    next_offset = 0;
    head = 0;
    model_valid = '0;
    model_live = 1'b0;
    pending_valid = '0;
    directed_index = 0;
    inst_valid_i = '0;
    inst_i = '0;
    redirect_i = '0;
    ftq_head_i = '0;
    uop_ready_i = 1'b0;
    reset_left = 0;

    #1 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Stimulus, just after the edge
      if (reset_left == 0 && cycle > 100 && $urandom_range(0, 2999) == 0) begin
        enter_reset();
        reset_left = $urandom_range(1, 4);
      end
      if (!pending_valid[0]) new_pending();
      redirect = rand_redirect();
      inst_valid_i = '0;
      if ($urandom_range(0, 4) != 0) begin
        inst_valid_i = pending_valid;
        for (int i = 0; i < Width; i++) inst_i[i] = pending[i];
      end
      uop_ready_i = $urandom_range(0, 3) != 0;
      redirect_i  = redirect;
      if (((block - head + Entries) % Entries) > Entries / 2) head = oldest_block();
      ftq_head_i = sq_ftq_idx_t'(head);

      // Checks, mid-cycle
      @(negedge clk_i);
      if (!rst_ni) begin
        reset_cycles++;
        if (inst_ready_o !== 1'b0 || uop_valid_o !== '0) begin
          $error("handshake active during reset");
          errors++;
        end
        @(posedge clk_i);
        reset_left--;
        if (reset_left == 0) begin
          #1 rst_ni = 1'b1;
          block = 0;
          head = 0;
          next_offset = 0;
          pending_valid = '0;
        end else begin
          #1;
        end
        continue;
      end
      check_outputs(accept);

      // Model update at the edge
      @(posedge clk_i);
      if (accept) begin
        for (int i = 0; i < Width; i++) begin
          bit killed;
          killed = inst_valid_i[i] &&
              ref_kill(redirect, ftq_head_i, inst_i[i].ftq_idx, inst_i[i].offset);
          if (killed) incoming_kills++;
          model_valid[i] = inst_valid_i[i] && !killed;
          model_inst[i]  = inst_i[i];
        end
        if (inst_valid_i[0]) pending_valid = '0;
      end else begin
        for (int i = 0; i < Width; i++) begin
          if (model_valid[i] && ref_kill(
                  redirect, ftq_head_i, model_inst[i].ftq_idx, model_inst[i].offset
              )) begin
            model_valid[i] = 1'b0;
            held_kills++;
          end
        end
      end
      model_live = 1'b1;
      if (redirect.valid && redirect.src != SqSrcPredecode) restart_stream(redirect);
      #1;
    end

    // Coverage of the stimulus itself
    foreach (ops[i]) begin
      if (op_hits[i] == 0) begin
        $error("table row %s was never decoded", ops[i].name);
        errors++;
      end
    end
    for (int cls = 0; cls <= SqUopException; cls++) begin
      if (class_seen[cls] == 0) begin
        $error("class %0d never delivered", cls);
        errors++;
      end
    end
    if (fused_li < 50 || fused_call < 50 || overflow_pairs == 0 || split_block_pairs == 0 ||
        held_kills == 0 || incoming_kills == 0 || resets < 3) begin
      $error("thin stimulus: li %0d call %0d overflow %0d split %0d kills %0d/%0d resets %0d",
             fused_li, fused_call, overflow_pairs, split_block_pairs, held_kills, incoming_kills,
             resets);
      errors++;
    end
    $display("decode %s: %0d rows, %0d micro-ops, fused li %0d call %0d, resets %0d, errors %0d",
             Small ? "small" : "large", rows_out, uops_out, fused_li, fused_call, resets, errors);
    if (errors != 0) $fatal(1, "decode test failed");
    $display("PASS");
    $finish;
  end

endmodule
