// Binary search tree built from a fixed pseudo-random sequence, walked in order and searched
// repeatedly with a short cycle of keys
#define NODES 255
#define QUERIES 16
#define ROUNDS 230
#define WALKS 8

struct node {
  unsigned int key;
  struct node *left;
  struct node *right;
};

static struct node pool[NODES];
static unsigned int keys[NODES];
static unsigned int queries[QUERIES];

static unsigned int next_random(unsigned int *seed) {
  *seed = *seed * 1664525u + 1013904223u;
  return *seed >> 8;
}

// Returns 0 when the key was already present
static int insert(struct node **root, struct node *fresh) {
  struct node **link = root;
  while (*link != 0) {
    if (fresh->key == (*link)->key) return 0;
    link = (fresh->key < (*link)->key) ? &(*link)->left : &(*link)->right;
  }
  fresh->left = 0;
  fresh->right = 0;
  *link = fresh;
  return 1;
}

// In-order walk: the keys must come out ascending
__attribute__((noinline)) static int walk(const struct node *tree, unsigned int *last,
                                          unsigned int *sum) {
  int count = 0;
  if (tree == 0) return 0;
  count += walk(tree->left, last, sum);
  if (tree->key <= *last) return -1000;
  *last = tree->key;
  *sum += tree->key;
  count += 1 + walk(tree->right, last, sum);
  return count;
}

__attribute__((noinline)) static const struct node *search(const struct node *tree,
                                                           unsigned int key) {
  while (tree != 0 && tree->key != key) tree = (key < tree->key) ? tree->left : tree->right;
  return tree;
}

int main(void) {
  struct node *root = 0;
  unsigned int seed = 12345;
  unsigned int count = 0;
  unsigned int expected_sum = 0;
  unsigned int found = 0;
  unsigned int expected_found = 0;

  // Build
  while (count < NODES) {
    pool[count].key = next_random(&seed) & 0xffff;
    if (insert(&root, &pool[count])) {
      keys[count] = pool[count].key;
      expected_sum += pool[count].key;
      count++;
    }
  }

  // Walk
  for (int pass = 0; pass < WALKS; pass++) {
    unsigned int last = 0;
    unsigned int sum = 0;
    if (walk(root, &last, &sum) != NODES) return 1;
    if (sum != expected_sum) return 2;
  }

  // Odd queries are one above a key, which is mostly not in the tree; a linear scan says
  for (int q = 0; q < QUERIES; q++) {
    queries[q] = keys[(q * 37) % NODES] + (q & 1);
    for (int k = 0; k < NODES; k++) {
      if (keys[k] == queries[q]) {
        expected_found++;
        break;
      }
    }
  }

  // Search
  for (int round = 0; round < ROUNDS; round++) {
    for (int q = 0; q < QUERIES; q++) {
      const struct node *hit = search(root, queries[q]);
      if (hit != 0) {
        if (hit->key != queries[q]) return 3;
        found++;
      }
    }
  }
  return found != expected_found * ROUNDS ? 4 : 0;
}
