// Recursion deeper than the return stack, with a data-dependent branch after every return on the
// way out and two recursive call sites, so that returns past the stack's reach change target
#define MAX_DEPTH 72
#define ROUNDS 60

static unsigned char bits[MAX_DEPTH + 1];

__attribute__((noinline)) static unsigned int dive(int depth, unsigned int value) {
  unsigned int result;
  if (depth == 0) return value;
  if (bits[depth] & 2) {
    result = dive(depth - 1, value + 1);
  } else {
    result = dive(depth - 1, value ^ (unsigned int)depth);
  }

  // Random per level, so it mispredicts on the return path
  if (bits[depth] & 1) {
    result = result * 3 + (unsigned int)depth;
  } else {
    result = result - (unsigned int)depth;
  }
  return result;
}

static unsigned int expected(int depth, unsigned int value) {
  for (int d = depth; d > 0; d--) value = (bits[d] & 2) ? value + 1 : value ^ (unsigned int)d;
  for (int d = 1; d <= depth; d++) {
    value = (bits[d] & 1) ? value * 3 + (unsigned int)d : value - (unsigned int)d;
  }
  return value;
}

int main(void) {
  unsigned int seed = 99;
  for (int round = 0; round < ROUNDS; round++) {
    // Depths 20 to 72: within the small build's stack, past it, and past the large build's
    int depth = 20 + (round * 13) % (MAX_DEPTH - 19);
    for (int d = 0; d <= MAX_DEPTH; d++) {
      seed = seed * 1664525u + 1013904223u;
      bits[d] = (unsigned char)(seed >> 24);
    }
    if (dive(depth, (unsigned int)round) != expected(depth, (unsigned int)round)) return 1;
  }
  return 0;
}
