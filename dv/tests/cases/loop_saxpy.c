// Double-precision saxpy over two arrays, unrolled by eight, repeated over many passes
#define LENGTH 256
#define PASSES 128

static double x[LENGTH];
static double y[LENGTH];

// Whole numbers below 2^20 keep every sum exact, so fused and separate multiply-adds agree
static void saxpy(double a, const double *in, double *out) {
#pragma GCC unroll 8
  for (int i = 0; i < LENGTH; i++) out[i] = a * in[i] + out[i];
}

int main(void) {
  long total = 0;
  for (int i = 0; i < LENGTH; i++) {
    x[i] = (double)((i * 37) & 63);
    y[i] = (double)(i & 15);
  }
  for (int pass = 0; pass < PASSES; pass++) saxpy((double)((pass & 3) + 1), x, y);
  for (int i = 0; i < LENGTH; i++) total += (long)y[i];
  // y[i] ends at (i & 15) + 320 x[i], because the pass multipliers add up to 320
  return total != 2582400;
}
