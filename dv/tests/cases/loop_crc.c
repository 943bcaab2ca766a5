// Table-driven CRC-32 over a buffer, byte by byte with the loop unrolled by eight
#define BUFFER_BYTES 1024
#define PASSES 20

static unsigned int table[256];
static unsigned char buffer[BUFFER_BYTES];

static void build_table(void) {
  for (unsigned int n = 0; n < 256; n++) {
    unsigned int c = n;
    for (int k = 0; k < 8; k++) c = (c & 1) ? 0xedb88320u ^ (c >> 1) : c >> 1;
    table[n] = c;
  }
}

static unsigned int crc32(unsigned int crc, const unsigned char *data, int length) {
  crc = ~crc;
#pragma GCC unroll 8
  for (int i = 0; i < length; i++) crc = table[(crc ^ data[i]) & 0xff] ^ (crc >> 8);
  return ~crc;
}

int main(void) {
  static const unsigned char check[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  unsigned int seed = 1;
  unsigned int crc = 0;

  // The catalogue's check value of CRC-32
  build_table();
  if (crc32(0, check, 9) != 0xcbf43926u) return 1;

  for (int i = 0; i < BUFFER_BYTES; i++) {
    seed = seed * 1103515245u + 12345u;
    buffer[i] = (unsigned char)(seed >> 16);
  }

  // One CRC over twenty copies of the buffer, as zlib computes it
  for (int pass = 0; pass < PASSES; pass++) crc = crc32(crc, buffer, BUFFER_BYTES);
  return crc != 0x1e0d35ddu ? 2 : 0;
}
