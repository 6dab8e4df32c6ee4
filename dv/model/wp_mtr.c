/* Branch tables and constraint checker */
#include <stdio.h>
#include <string.h>

#include "wp_model.h"

#define BRANCH_SPAN 5

int wp_branch_load(wp_branch_table_t *table, const char *path)
{
  FILE *in = fopen(path, "r");
  char line[256];
  int have_header = 0, count = 0;

  memset(table, 0, sizeof(*table));
  if (!in) {
    fprintf(stderr, "wp_branch_load: cannot open %s\n", path);
    return -1;
  }

  /* Read the length, then one position and enable word a line */
  while (fgets(line, sizeof(line), in)) {
    int pos;
    unsigned int enable;
    if (line[0] == '#' || line[0] == '\n')
      continue;
    if (!have_header) {
      if (sscanf(line, "%d", &table->len) != 1 || table->len < 1 || table->len > WP_BT_POS) {
        fprintf(stderr, "wp_branch_load: bad length in %s\n", path);
        fclose(in);
        return -1;
      }
      have_header = 1;
      continue;
    }
    if (sscanf(line, "%d %x", &pos, &enable) != 2 || pos != count || pos >= table->len) {
      fprintf(stderr, "wp_branch_load: bad entry line in %s\n", path);
      fclose(in);
      return -1;
    }
    table->enable[pos] = enable;
    count++;
  }
  fclose(in);
  if (count != table->len) {
    fprintf(stderr, "wp_branch_load: %s has %d of %d positions\n", path, count, table->len);
    return -1;
  }
  return 0;
}

int wp_branch_index(const unsigned char *x, int k)
{
  int index = 0, i;

  for (i = BRANCH_SPAN - 1; i >= 0; i--)
    index = (index << 1) | (x[k - i] & 1);
  return index;
}

int wp_branch_violation(const wp_branch_table_t *table, const unsigned char *x,
                        const int *pos, int n)
{
  int k;

  for (k = BRANCH_SPAN - 1; k < n; k++) {
    if (pos[k] < 0)
      continue;
    if (!((table->enable[pos[k]] >> wp_branch_index(x, k)) & 1))
      return k;
  }
  return -1;
}

void wp_branch_positions(const wp_code_t *code, int coded_bits, int bt_len, int *pos)
{
  int n = code->nb * WP_Z, run = 0, k;

  /* Count data bits, and constrain a step only after five data bits in a row */
  for (k = 0; k < n; k++) {
    int s = wp_layout_sys_index(code->nb, code->mb, code->pper, k);
    if (s < 0 || s >= coded_bits) {
      run = 0;
      pos[k] = -1;
      continue;
    }
    run++;
    pos[k] = run >= BRANCH_SPAN ? s % bt_len : -1;
  }
}

#define TABLE_HANDLES 16

static wp_branch_table_t branch_handle[TABLE_HANDLES];
static wp_codebook_t book_handle[TABLE_HANDLES];
static int branch_used, book_used;
static char branch_path[TABLE_HANDLES][256];
static char book_path[TABLE_HANDLES][256];

/* Table files are opened once, and a second open of a path returns its handle */
int wp_dpi_branch_open(const char *path)
{
  for (int h = 0; h < branch_used; h++)
    if (strcmp(branch_path[h], path) == 0)
      return h;
  if (branch_used >= TABLE_HANDLES || wp_branch_load(&branch_handle[branch_used], path) != 0)
    return -1;
  snprintf(branch_path[branch_used], sizeof(branch_path[0]), "%s", path);
  return branch_used++;
}

int wp_dpi_branch_word(int h, int pos)
{
  if (h < 0 || h >= branch_used || pos < -1 || pos >= branch_handle[h].len)
    return 0;
  if (pos < 0)
    return branch_handle[h].len;
  return (int)branch_handle[h].enable[pos];
}

int wp_dpi_codebook_open(const char *path)
{
  for (int h = 0; h < book_used; h++)
    if (strcmp(book_path[h], path) == 0)
      return h;
  if (book_used >= TABLE_HANDLES || wp_codebook_load(&book_handle[book_used], path) != 0)
    return -1;
  snprintf(book_path[book_used], sizeof(book_path[0]), "%s", path);
  return book_used++;
}

int wp_dpi_codebook_word(int h, int data)
{
  if (h < 0 || h >= book_used || data < -1 || data >= book_handle[h].entries)
    return 0;
  if (data < 0)
    return book_handle[h].m | book_handle[h].n << 8;
  return book_handle[h].forward[data];
}

const wp_codebook_t *wp_codebook_of(int h)
{
  if (h < 0 || h >= book_used)
    return NULL;
  return &book_handle[h];
}
