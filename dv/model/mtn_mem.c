/* =============================================================================
 * mtn_mem.c
 * Sparse memory image with per-byte write counts
 * ============================================================================= */

#include <stdlib.h>
#include <string.h>

#include "mtn_model.h"
#include "mtn_model_int.h"

/* ---------------------------------------------------------------------------
 * Page table
 * ------------------------------------------------------------------------- */

#define PAGE_BITS   12
#define PAGE_BYTES  (1u << PAGE_BITS)
#define DIR_BITS    10
#define DIR_ENTRIES (1u << DIR_BITS)

typedef struct {
  uint8_t data[PAGE_BYTES];
  uint8_t count[PAGE_BYTES];
} mem_page_t;

static mem_page_t **directory[DIR_ENTRIES];

static mem_page_t *page_of(uint32_t addr, int create)
{
  uint32_t top = addr >> (PAGE_BITS + DIR_BITS);
  uint32_t mid = (addr >> PAGE_BITS) & (DIR_ENTRIES - 1);

  if (!directory[top]) {
    if (!create)
      return NULL;
    directory[top] = (mem_page_t **)calloc(DIR_ENTRIES, sizeof(mem_page_t *));
    if (!directory[top])
      abort();
  }
  if (!directory[top][mid]) {
    if (!create)
      return NULL;
    directory[top][mid] = (mem_page_t *)calloc(1, sizeof(mem_page_t));
    if (!directory[top][mid])
      abort();
  }
  return directory[top][mid];
}

void mtn_mem_reset(void)
{
  uint32_t top, mid;

  for (top = 0; top < DIR_ENTRIES; top++) {
    if (!directory[top])
      continue;
    for (mid = 0; mid < DIR_ENTRIES; mid++)
      free(directory[top][mid]);
    free(directory[top]);
    directory[top] = NULL;
  }
}

/* ---------------------------------------------------------------------------
 * Byte access
 * ------------------------------------------------------------------------- */

uint8_t mtn_mem_read_byte(uint32_t addr)
{
  mem_page_t *page = page_of(addr, 0);

  return page ? page->data[addr & (PAGE_BYTES - 1)] : 0;
}

void mtn_mem_poke_byte(uint32_t addr, uint8_t value)
{
  page_of(addr, 1)->data[addr & (PAGE_BYTES - 1)] = value;
}

uint32_t mtn_mem_read_word(uint32_t addr)
{
  uint32_t value = 0;
  int byte;

  for (byte = 3; byte >= 0; byte--)
    value = (value << 8) | mtn_mem_read_byte(addr + (uint32_t)byte);
  return value;
}

void mtn_mem_poke_word(uint32_t addr, uint32_t value)
{
  int byte;

  for (byte = 0; byte < 4; byte++)
    mtn_mem_poke_byte(addr + (uint32_t)byte, (uint8_t)(value >> (8 * byte)));
}

int mtn_mem_write_count(uint32_t addr)
{
  mem_page_t *page = page_of(addr, 0);

  return page ? page->count[addr & (PAGE_BYTES - 1)] : 0;
}

/* ---------------------------------------------------------------------------
 * Beat access
 * ------------------------------------------------------------------------- */

void mtn_mem_read_beat(uint32_t addr, uint32_t data[16])
{
  int word;

  addr &= ~63u;
  for (word = 0; word < 16; word++)
    data[word] = mtn_mem_read_word(addr + 4u * (uint32_t)word);
}

void mtn_mem_poke_beat(uint32_t addr, const uint32_t data[16])
{
  int word;

  addr &= ~63u;
  for (word = 0; word < 16; word++)
    mtn_mem_poke_word(addr + 4u * (uint32_t)word, data[word]);
}

void mtn_mem_write_beat(uint32_t addr, const uint32_t data[16], const uint32_t strb[2])
{
  mem_page_t *page;
  uint32_t offset;
  int byte;

  addr &= ~63u;
  page = page_of(addr, 1);
  offset = addr & (PAGE_BYTES - 1);
  for (byte = 0; byte < 64; byte++) {
    if (!((strb[byte / 32] >> (byte % 32)) & 1u))
      continue;
    page->data[offset + byte] = (uint8_t)(data[byte / 4] >> (8 * (byte % 4)));
    if (page->count[offset + byte] < 255)
      page->count[offset + byte]++;
  }
}

/* ---------------------------------------------------------------------------
 * Write counts
 * ------------------------------------------------------------------------- */

void mtn_mem_clear_write_counts(void)
{
  uint32_t top, mid;

  for (top = 0; top < DIR_ENTRIES; top++) {
    if (!directory[top])
      continue;
    for (mid = 0; mid < DIR_ENTRIES; mid++)
      if (directory[top][mid])
        memset(directory[top][mid]->count, 0, PAGE_BYTES);
  }
}

void mtn_mem_for_each_written(void (*visit)(uint32_t addr, int count, void *context),
                              void *context)
{
  uint32_t top, mid, byte;

  for (top = 0; top < DIR_ENTRIES; top++) {
    if (!directory[top])
      continue;
    for (mid = 0; mid < DIR_ENTRIES; mid++) {
      mem_page_t *page = directory[top][mid];
      if (!page)
        continue;
      for (byte = 0; byte < PAGE_BYTES; byte++)
        if (page->count[byte])
          visit((top << (PAGE_BITS + DIR_BITS)) | (mid << PAGE_BITS) | byte,
                page->count[byte], context);
    }
  }
}
