// Stack-machine interpreter that dispatches through a tree of compares, so that every bytecode
// costs a few conditional branches whose outcomes follow the bytecode program
enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_PICK,
  OP_ADD,
  OP_SUB,
  OP_XOR,
  OP_AND,
  OP_LT,
  OP_JZ,
  OP_JNZ,
  OP_HALT
};

// Variables of the bytecode programs
enum { V_SUM, V_COUNT, V_I, V_J, V_X };

// Four-entry table read by the first program; entry i & 3 decides its data branches
static const int table[4] = {37, 202, 91, 140};

// sum = 0; count = 0; i = 1000;
// do { x = table[i & 3]; if (x < 128) sum += x; if (x & 1) sum ^= i; if (x < 128) count += 1;
//   i -= 1; } while (i);
static const int scan_program[] = {
    OP_PUSH, 0, OP_STORE, V_SUM, OP_PUSH, 0, OP_STORE, V_COUNT, OP_PUSH, 1000, OP_STORE, V_I,
    // loop at 12
    OP_LOAD, V_I, OP_PUSH, 3, OP_AND, OP_PICK, OP_STORE, V_X,
    OP_LOAD, V_X, OP_PUSH, 128, OP_LT, OP_JZ, 34,
    OP_LOAD, V_SUM, OP_LOAD, V_X, OP_ADD, OP_STORE, V_SUM,
    // odd test at 34
    OP_LOAD, V_X, OP_PUSH, 1, OP_AND, OP_JZ, 48,
    OP_LOAD, V_SUM, OP_LOAD, V_I, OP_XOR, OP_STORE, V_SUM,
    // second test of the same entry at 48
    OP_LOAD, V_X, OP_PUSH, 128, OP_LT, OP_JZ, 62,
    OP_LOAD, V_COUNT, OP_PUSH, 1, OP_ADD, OP_STORE, V_COUNT,
    // loop end at 62
    OP_LOAD, V_I, OP_PUSH, 1, OP_SUB, OP_STORE, V_I, OP_LOAD, V_I, OP_JNZ, 12,
    OP_HALT};

// sum = 0; i = 120; do { j = 5; do { if (j < 3) sum += i; else sum ^= j; j -= 1; } while (j);
//   i -= 1; } while (i);
static const int nest_program[] = {
    OP_PUSH, 0, OP_STORE, V_SUM, OP_PUSH, 120, OP_STORE, V_I,
    // outer loop at 8
    OP_PUSH, 5, OP_STORE, V_J,
    // inner loop at 12
    OP_LOAD, V_J, OP_PUSH, 3, OP_LT, OP_JZ, 30,
    OP_LOAD, V_SUM, OP_LOAD, V_I, OP_ADD, OP_STORE, V_SUM, OP_PUSH, 0, OP_JZ, 37,
    // j at or above 3 at 30
    OP_LOAD, V_SUM, OP_LOAD, V_J, OP_XOR, OP_STORE, V_SUM,
    // inner loop end at 37
    OP_LOAD, V_J, OP_PUSH, 1, OP_SUB, OP_STORE, V_J, OP_LOAD, V_J, OP_JNZ, 12,
    OP_LOAD, V_I, OP_PUSH, 1, OP_SUB, OP_STORE, V_I, OP_LOAD, V_I, OP_JNZ, 8,
    OP_HALT};

// The dispatch splits the opcode range in halves instead of using a switch, because a dense
// switch becomes a jump table, which the interp and dispatch programs already cover.
static int run(const int *code, int *variables) {
  int stack[16];
  int top = 0;
  int pc = 0;
  for (;;) {
    int op = code[pc++];
    if (op < OP_ADD) {
      if (op < OP_STORE) {
        if (op == OP_PUSH) {
          stack[top++] = code[pc++];
        } else {
          stack[top++] = variables[code[pc++]];
        }
      } else if (op == OP_STORE) {
        variables[code[pc++]] = stack[--top];
      } else {
        stack[top - 1] = table[stack[top - 1]];
      }
    } else if (op < OP_LT) {
      int right = stack[--top];
      if (op < OP_XOR) {
        if (op == OP_ADD) {
          stack[top - 1] += right;
        } else {
          stack[top - 1] -= right;
        }
      } else if (op == OP_XOR) {
        stack[top - 1] ^= right;
      } else {
        stack[top - 1] &= right;
      }
    } else if (op < OP_JNZ) {
      if (op == OP_LT) {
        int right = stack[--top];
        stack[top - 1] = stack[top - 1] < right;
      } else {
        if (stack[--top] == 0) {
          pc = code[pc];
        } else {
          pc++;
        }
      }
    } else if (op == OP_JNZ) {
      if (stack[--top] != 0) {
        pc = code[pc];
      } else {
        pc++;
      }
    } else {
      return top;
    }
  }
}

int main(void) {
  int variables[5] = {0, 0, 0, 0, 0};
  int sum = 0;
  int count = 0;

  if (run(scan_program, variables) != 0) return 1;
  for (int i = 1000; i != 0; i--) {
    int x = table[i & 3];
    if (x < 128) sum += x;
    if (x & 1) sum ^= i;
    if (x < 128) count += 1;
  }
  if (variables[V_SUM] != sum || variables[V_COUNT] != count) return 2;

  sum = 0;
  if (run(nest_program, variables) != 0) return 3;
  for (int i = 120; i != 0; i--) {
    for (int j = 5; j != 0; j--) {
      if (j < 3) sum += i;
      else sum ^= j;
    }
  }
  return variables[V_SUM] != sum ? 4 : 0;
}
