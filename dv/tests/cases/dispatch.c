// Register-machine interpreter whose dispatch is a dense switch, compiled to a jump table; the
// bytecode's own loops and tests leave branch outcomes that tell its jump targets apart
enum opcode {
  OP_SET,
  OP_ADD,
  OP_XOR,
  OP_ANDI,
  OP_MULI,
  OP_BEQZ,
  OP_JMP,
  OP_LOOP,
  OP_HALT
};

struct insn {
  unsigned char op;
  unsigned char dst;
  unsigned char src;
  unsigned char other;
  int imm;
};

// r0 = 0; r1 = 640;
// do { r2 = 6; do { if (r2 & 1) r0 ^= r1; else r0 += r2; r0 = r0 * 5; } while (--r2);
//   r0 += r1; } while (--r1);
static const struct insn program[] = {
    {OP_SET, 0, 0, 0, 0},
    {OP_SET, 1, 0, 0, 640},
    // outer loop at 2
    {OP_SET, 2, 0, 0, 6},
    // inner loop at 3
    {OP_ANDI, 3, 2, 0, 1},
    {OP_BEQZ, 0, 3, 0, 7},
    {OP_XOR, 0, 0, 1, 0},
    {OP_JMP, 0, 0, 0, 8},
    {OP_ADD, 0, 0, 2, 0},
    // join at 8
    {OP_MULI, 0, 0, 0, 5},
    {OP_LOOP, 2, 0, 0, 3},
    {OP_ADD, 0, 0, 1, 0},
    {OP_LOOP, 1, 0, 0, 2},
    {OP_HALT, 0, 0, 0, 0}};

static unsigned int run(const struct insn *code, unsigned int *regs) {
  unsigned int steps = 0;
  int pc = 0;
  for (;;) {
    const struct insn *now = &code[pc++];
    steps++;
    switch (now->op) {
      case OP_SET: regs[now->dst] = (unsigned int)now->imm; break;
      case OP_ADD: regs[now->dst] = regs[now->src] + regs[now->other]; break;
      case OP_XOR: regs[now->dst] = regs[now->src] ^ regs[now->other]; break;
      case OP_ANDI: regs[now->dst] = regs[now->src] & (unsigned int)now->imm; break;
      case OP_MULI: regs[now->dst] = regs[now->src] * (unsigned int)now->imm; break;
      case OP_BEQZ: if (regs[now->src] == 0) pc = now->imm; break;
      case OP_JMP: pc = now->imm; break;
      case OP_LOOP: if (--regs[now->dst] != 0) pc = now->imm; break;
      case OP_HALT: return steps;
      default: return 0;
    }
  }
}

int main(void) {
  unsigned int regs[4] = {0, 0, 0, 0};
  unsigned int sum = 0;
  unsigned int steps = run(program, regs);
  for (unsigned int outer = 640; outer != 0; outer--) {
    for (unsigned int inner = 6; inner != 0; inner--) {
      if (inner & 1) sum ^= outer;
      else sum += inner;
      sum *= 5;
    }
    sum += outer;
  }
  if (regs[0] != sum) return 1;

  // Per outer iteration: the set, six bodies of six or five, and two more
  return steps != 2 + 640u * (1 + 3 * 6 + 3 * 5 + 2) + 1 ? 2 : 0;
}
