/* RAM bit-flip hook for the common testbenches, armed one read at a time */

#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { RAM_IDS = 16 };

static int armed[RAM_IDS];
static int armed_addr[RAM_IDS];
static int armed_bit[RAM_IDS];
static int calls[RAM_IDS];

static void check_id(int ram_id) {
  if (ram_id < 0 || ram_id >= RAM_IDS) {
    fprintf(stderr, "lhn_ram_flip: RAM ID %d out of range\n", ram_id);
    abort();
  }
}

/* Called by the RAM models on every read, before the word is read */
int lhn_ram_flip(int ram_id, int addr, int width) {
  (void)width;
  check_id(ram_id);
  calls[ram_id]++;
  if (armed[ram_id] && armed_addr[ram_id] == addr) {
    armed[ram_id] = 0;
    return armed_bit[ram_id];
  }
  return -1;
}

/* The next read of addr in this RAM gets bit_index as the hook's answer */
void lhn_ram_flip_arm(int ram_id, int addr, int bit_index) {
  check_id(ram_id);
  armed[ram_id] = 1;
  armed_addr[ram_id] = addr;
  armed_bit[ram_id] = bit_index;
}

int lhn_ram_flip_pending(int ram_id) {
  check_id(ram_id);
  return armed[ram_id];
}

int lhn_ram_flip_calls(int ram_id) {
  check_id(ram_id);
  return calls[ram_id];
}

#ifdef __cplusplus
}
#endif
