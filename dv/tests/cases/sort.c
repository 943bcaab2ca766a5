// Quicksort and insertion sort of pseudo-random arrays, checked for order and content
#define QUICK_COUNT 400
#define INSERTION_COUNT 128

static int quick_data[QUICK_COUNT];
static int insertion_data[INSERTION_COUNT];
static unsigned int seed = 12345;

static int next_random(void) {
  seed = seed * 1103515245u + 12345u;
  return (int)((seed >> 8) & 0xffff);
}

static void quicksort(int *data, int low, int high) {
  while (low < high) {
    int pivot = data[(low + high) / 2];
    int i = low;
    int j = high;
    while (i <= j) {
      while (data[i] < pivot) i++;
      while (data[j] > pivot) j--;
      if (i <= j) {
        int swap = data[i];
        data[i] = data[j];
        data[j] = swap;
        i++;
        j--;
      }
    }
    // Recurse into the smaller half, loop on the larger
    if (j - low < high - i) {
      quicksort(data, low, j);
      low = i;
    } else {
      quicksort(data, i, high);
      high = j;
    }
  }
}

static void insertion_sort(int *data, int count) {
  for (int i = 1; i < count; i++) {
    int value = data[i];
    int j = i - 1;
    while (j >= 0 && data[j] > value) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = value;
  }
}

static int check_sorted(const int *data, int count, unsigned int expected_sum) {
  unsigned int sum = 0;
  for (int i = 0; i < count; i++) {
    if (i > 0 && data[i - 1] > data[i]) return 1;
    sum += (unsigned int)data[i];
  }
  return sum != expected_sum;
}

int main(void) {
  unsigned int quick_sum = 0;
  unsigned int insertion_sum = 0;
  for (int i = 0; i < QUICK_COUNT; i++) {
    quick_data[i] = next_random();
    quick_sum += (unsigned int)quick_data[i];
  }
  for (int i = 0; i < INSERTION_COUNT; i++) {
    insertion_data[i] = next_random();
    insertion_sum += (unsigned int)insertion_data[i];
  }
  quicksort(quick_data, 0, QUICK_COUNT - 1);
  insertion_sort(insertion_data, INSERTION_COUNT);
  if (check_sorted(quick_data, QUICK_COUNT, quick_sum)) return 1;
  if (check_sorted(insertion_data, INSERTION_COUNT, insertion_sum)) return 2;
  return 0;
}
