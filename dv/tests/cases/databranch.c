// Data-dependent and correlated branches over a pseudo-random array
#define COUNT 1024

static unsigned char data[COUNT];

int main(void) {
  unsigned int seed = 7;
  int small = 0;
  int medium = 0;
  int large = 0;
  int odd = 0;
  int pattern = 0;
  int expected_small = 0;
  for (int i = 0; i < COUNT; i++) {
    seed = seed * 1664525u + 1013904223u;
    data[i] = (unsigned char)(seed >> 24);
    if (data[i] < 64) expected_small++;
  }
  for (int pass = 0; pass < 4; pass++) {
    for (int i = 0; i < COUNT; i++) {
      unsigned int value = data[i];
      if (value < 64) {
        small++;
      } else if (value < 160) {
        medium++;
      } else {
        large++;
      }
      // Correlated with the branch above
      if (value < 32) odd += 2;
      if (value & 1) odd++;
      if ((i & 3) == 1) pattern++;
    }
  }
  if (small != 4 * expected_small) return 1;
  if (small + medium + large != 4 * COUNT) return 2;
  if (pattern != COUNT) return 3;
  return odd == 0;
}
