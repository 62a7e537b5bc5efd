/* RAM bit-flip hook for the directory testbench */

#ifdef __cplusplus
extern "C" {
#endif

enum { ARMED_MAX = 256, READ_LOG_MAX = 64 };

struct flip {
  int ram_id;
  int addr;
  int bit_index;
};

static struct flip armed[ARMED_MAX];
static int armed_count;

static struct flip read_log[READ_LOG_MAX];
static int read_head;
static int read_count;
static int read_overflow;

/* A flip armed for a word fires on its next read and is then gone. */
void dir_flip_arm(int ram_id, int addr, int bit_index) {
  if (armed_count < ARMED_MAX) {
    armed[armed_count].ram_id = ram_id;
    armed[armed_count].addr = addr;
    armed[armed_count].bit_index = bit_index;
    armed_count++;
  }
}

void dir_flip_clear(void) {
  armed_count = 0;
  read_head = 0;
  read_count = 0;
  read_overflow = 0;
}

int dir_flip_overflow(void) { return read_overflow; }

/* Every read is logged with the bit it flipped, or -1. The RAM model asks again
   after a flip within the same read, and that follow-up call is not a read. */
static int follow_up;

int lhn_ram_flip(int ram_id, int addr, int width) {
  int bit_index = -1;
  if (follow_up) {
    follow_up = 0;
    return -1;
  }
  for (int i = 0; i < armed_count; i++) {
    if (armed[i].ram_id == ram_id && armed[i].addr == addr) {
      bit_index = armed[i].bit_index;
      armed[i] = armed[armed_count - 1];
      armed_count--;
      break;
    }
  }
  if (bit_index >= width) {
    bit_index = -1;
  }
  follow_up = bit_index >= 0;
  if (read_count < READ_LOG_MAX) {
    int slot = (read_head + read_count) % READ_LOG_MAX;
    read_log[slot].ram_id = ram_id;
    read_log[slot].addr = addr;
    read_log[slot].bit_index = bit_index;
    read_count++;
  } else {
    read_overflow = 1;
  }
  return bit_index;
}

int dir_flip_read_pop(int *ram_id, int *addr, int *bit_index) {
  if (read_count == 0) {
    return 0;
  }
  *ram_id = read_log[read_head].ram_id;
  *addr = read_log[read_head].addr;
  *bit_index = read_log[read_head].bit_index;
  read_head = (read_head + 1) % READ_LOG_MAX;
  read_count--;
  return 1;
}

#ifdef __cplusplus
}
#endif
