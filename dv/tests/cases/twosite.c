// One function called from two sites in a loop, so its return alternates between them
__attribute__((noinline)) static unsigned int mix(unsigned int value) {
  return (value * 2654435761u) ^ (value >> 7);
}

int main(void) {
  unsigned int first = 0;
  unsigned int second = 0;
  for (unsigned int i = 0; i < 3000; i++) {
    first += mix(i);
    second ^= mix(first);
  }
  unsigned int check_first = 0;
  unsigned int check_second = 0;
  for (unsigned int i = 0; i < 3000; i++) {
    unsigned int a = (i * 2654435761u) ^ (i >> 7);
    check_first += a;
    check_second ^= (check_first * 2654435761u) ^ (check_first >> 7);
  }
  return (first != check_first) || (second != check_second);
}
