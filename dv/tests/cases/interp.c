// Bytecode interpreter whose dispatch is a dense switch, run on a small counting program
enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_XOR,
  OP_DUP,
  OP_JNZ,
  OP_JMP,
  OP_HALT
};

// total = 0; i = count; do { total += (i * 3) ^ (i & 7); i -= 1; } while (i);
static const int program[] = {
    OP_PUSH, 0,  OP_STORE, 0, OP_PUSH, 400, OP_STORE, 1,
    // loop at 8
    OP_LOAD, 1,  OP_PUSH,  3, OP_MUL,  OP_LOAD, 1, OP_PUSH, 7, OP_AND, OP_XOR,
    OP_LOAD, 0,  OP_ADD,   OP_STORE, 0,
    OP_LOAD, 1,  OP_PUSH,  1, OP_SUB,  OP_DUP,  OP_STORE, 1, OP_JNZ, 8,
    OP_HALT};

static int run(const int *code, int *variables) {
  int stack[16];
  int top = 0;
  int pc = 0;
  for (;;) {
    int op = code[pc++];
    switch (op) {
      case OP_PUSH: stack[top++] = code[pc++]; break;
      case OP_LOAD: stack[top++] = variables[code[pc++]]; break;
      case OP_STORE: variables[code[pc++]] = stack[--top]; break;
      case OP_ADD: top--; stack[top - 1] += stack[top]; break;
      case OP_SUB: top--; stack[top - 1] -= stack[top]; break;
      case OP_MUL: top--; stack[top - 1] *= stack[top]; break;
      case OP_AND: top--; stack[top - 1] &= stack[top]; break;
      case OP_XOR: top--; stack[top - 1] ^= stack[top]; break;
      case OP_DUP: stack[top] = stack[top - 1]; top++; break;
      case OP_JNZ: top--; if (stack[top] != 0) pc = code[pc]; else pc++; break;
      case OP_JMP: pc = code[pc]; break;
      case OP_HALT: return top;
      default: return -1;
    }
  }
}

int main(void) {
  int variables[4] = {0, 0, 0, 0};
  int expected = 0;
  if (run(program, variables) != 0) return 1;
  for (int i = 400; i != 0; i--) expected += (i * 3) ^ (i & 7);
  return variables[0] != expected;
}
