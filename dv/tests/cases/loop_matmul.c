// Matrix multiply of 16 x 16 integers, inner product fully unrolled, repeated over many passes
#define SIZE 16
#define PASSES 12

static int a[SIZE][SIZE];
static int b[SIZE][SIZE];
static int c[SIZE][SIZE];

static void multiply(void) {
  for (int i = 0; i < SIZE; i++) {
    for (int j = 0; j < SIZE; j++) {
      int sum = 0;
#pragma GCC unroll 16
      for (int k = 0; k < SIZE; k++) sum += a[i][k] * b[k][j];
      c[i][j] = sum;
    }
  }
}

int main(void) {
  unsigned int checksum = 0;
  for (int i = 0; i < SIZE; i++) {
    for (int j = 0; j < SIZE; j++) {
      a[i][j] = (i * 7 + j * 3) % 11 - 5;
      b[i][j] = (i * 5 + j * 13) % 17 - 8;
    }
  }

  // Each pass feeds one product element back into a, so every pass multiplies new values
  for (int pass = 0; pass < PASSES; pass++) {
    multiply();
    a[pass & 15][(pass * 5) & 15] = c[(pass * 3) & 15][pass & 15] & 0xfff;
  }
  for (int i = 0; i < SIZE; i++) {
    for (int j = 0; j < SIZE; j++) checksum = checksum * 31u + (unsigned int)c[i][j];
  }
  return checksum != 0xddad395fu;
}
