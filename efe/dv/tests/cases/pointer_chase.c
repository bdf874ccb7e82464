/* ========================================================================== */
/* pointer_chase.c : linked-list walks and tree searches                      */
/* ========================================================================== */

#define NOINLINE __attribute__((noinline))
#define NODES    384

/* Results of a host build of the same walks */
#define EXPECTED_TOTAL     2075828l
#define EXPECTED_DEPTHS    1142l

typedef struct node {
  struct node *next;
  long         value;
} node_t;

typedef struct tree {
  struct tree *left;
  struct tree *right;
  long         key;
} tree_t;

static node_t nodes[NODES];
static tree_t trees[NODES];

/* -------------------------------------------------------------------------- */
/* Setup                                                                      */
/* -------------------------------------------------------------------------- */
static unsigned long random_state = 0x2545F4914F6CDD1Dul;

static unsigned long next_random(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

/* Links the nodes into one cycle in a shuffled order */
NOINLINE static void build_list(void) {
  static unsigned short order[NODES];
  for (int i = 0; i < NODES; i++) order[i] = (unsigned short)i;
  for (int i = NODES - 1; i > 0; i--) {
    int            j    = (int)(next_random() % (unsigned long)(i + 1));
    unsigned short swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }
  for (int i = 0; i < NODES; i++) {
    nodes[order[i]].next  = &nodes[order[(i + 1) % NODES]];
    nodes[order[i]].value = (long)(next_random() & 0xFFFF);
  }
}

NOINLINE static tree_t *insert(tree_t *root, tree_t *leaf) {
  tree_t **link = &root;
  while (*link) link = leaf->key < (*link)->key ? &(*link)->left : &(*link)->right;
  *link = leaf;
  return root;
}

/* -------------------------------------------------------------------------- */
/* Walks                                                                      */
/* -------------------------------------------------------------------------- */
/* The exit test waits on the loaded value, so the loop exit is data-dependent */
NOINLINE static long walk_until(node_t *start, long limit) {
  long    sum  = 0;
  node_t *node = start;
  while (node->value < limit || sum < 3 * limit) {
    sum += node->value;
    node = node->next;
  }
  return sum;
}

NOINLINE static int depth_of(const tree_t *root, long key) {
  int depth = 0;
  while (root && root->key != key) {
    root = key < root->key ? root->left : root->right;
    depth++;
  }
  return root ? depth : -1;
}

/* -------------------------------------------------------------------------- */
/* Check                                                                      */
/* -------------------------------------------------------------------------- */
int main(void) {
  tree_t       *root = 0;
  long          total = 0;
  long          depths = 0;

  build_list();
  for (int pass = 0; pass < 8; pass++) total += walk_until(&nodes[pass * 17], 40000 + pass * 3000);

  for (int i = 0; i < NODES; i++) {
    trees[i].key = nodes[i].value * NODES + i;
    root = insert(root, &trees[i]);
  }
  for (int i = 0; i < NODES; i += 3) depths += depth_of(root, trees[i].key);
  depths += depth_of(root, -5);

  return (total != EXPECTED_TOTAL) + (depths != EXPECTED_DEPTHS);
}
