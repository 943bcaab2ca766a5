// Recursion deeper than the return stack, with returns to changing call sites
volatile int sink;

__attribute__((noinline)) static int descend(int depth, int salt) {
  int result;
  if (depth == 0) return salt;
  if (depth & 1) {
    result = descend(depth - 1, salt + 1);
    sink = result;
    return result * 3 + depth;
  }
  result = descend(depth - 1, salt ^ depth);
  sink = result;
  return result - depth;
}

__attribute__((noinline)) static int fibonacci(int n) {
  int result;
  if (n < 2) return n;
  result = fibonacci(n - 1);
  sink = result;
  return result + fibonacci(n - 2);
}

static int reference(int depth, int salt) {
  int result;
  for (int d = depth; d > 0; d--) {
    salt = (d & 1) ? salt + 1 : salt ^ d;
  }
  result = salt;
  for (int d = 1; d <= depth; d++) result = (d & 1) ? result * 3 + d : result - d;
  return result;
}

int main(void) {
  for (int round = 0; round < 40; round++) {
    int depth = 40 + (round * 7) % 60;
    if (descend(depth, round) != reference(depth, round)) return 1;
  }
  if (fibonacci(16) != 987) return 2;
  return 0;
}
