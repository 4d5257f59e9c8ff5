#include <stdio.h>

#include "ero_regs.h"

/* Access kinds as the register table of the specification names them */
enum access { RO, RW, WO, CMD, CLEAR };

struct reg {
  const char *name;
  unsigned address;
  enum access access;
  int has_fields;
  unsigned long fields;
  int has_reset;
  unsigned long reset;
  int has_range;
  unsigned long low;
  unsigned long high;
};

#define FIELDS(x) 1, (unsigned long)(x)
#define NO_FIELDS 0, 0ul
#define RESET(x) 1, (unsigned long)(x)
#define NO_RESET 0, 0ul
#define RANGE(a, b) 1, (unsigned long)(a), (unsigned long)(b)
#define NO_RANGE 0, 0ul, 0ul

static const struct reg regs[] = {
    {"ID", ERO_REG_ID, RO, FIELDS(0xFFFFFFFFul), RESET(ERO_ID_VALUE), NO_RANGE},
    {"PARAMS", ERO_REG_PARAMS, RO, FIELDS(ERO_PARAMS_CONNS_MASK | ERO_PARAMS_CONTEXTS16_MASK),
     NO_RESET, NO_RANGE},
    {"STATUS", ERO_REG_STATUS, RO, FIELDS(ERO_STATUS_INIT_DONE), NO_RESET, NO_RANGE},
    {"WR_CAP", ERO_REG_WR_CAP, RW, FIELDS(ERO_WR_CAP_MASK), RESET(ERO_WR_CAP_RESET),
     RANGE(ERO_WR_CAP_MIN, ERO_WR_CAP_MAX)},
    {"BURST_MIN", ERO_REG_BURST_MIN, RW, FIELDS(ERO_BURST_MIN_MASK), RESET(ERO_BURST_MIN_RESET),
     NO_RANGE},
    {"QUANTUM", ERO_REG_QUANTUM, RW, FIELDS(ERO_QUANTUM_MASK), RESET(ERO_QUANTUM_RESET), NO_RANGE},
    {"POOL_CAP", ERO_REG_POOL_CAP, RW, FIELDS(ERO_POOL_CAP_MASK), RESET(ERO_POOL_CAP_RESET),
     NO_RANGE},
    {"HOLD_CAP", ERO_REG_HOLD_CAP, RW, FIELDS(ERO_HOLD_CAP_MASK), RESET(ERO_HOLD_CAP_RESET),
     NO_RANGE},
    {"MODE_CONN", ERO_REG_MODE_CONN, RW, FIELDS(ERO_MODE_CONN_MASK), NO_RESET, NO_RANGE},
    {"MODE_CTRL", ERO_REG_MODE_CTRL, RW,
     FIELDS(ERO_MODE_CTRL_ENABLE | ERO_MODE_CTRL_ROLE_TARGET | ERO_MODE_CTRL_HDGST |
            ERO_MODE_CTRL_DDGST | ERO_MODE_CTRL_RX_PDA_MASK | ERO_MODE_CTRL_TX_PDA_MASK |
            ERO_MODE_CTRL_WEIGHT_MASK),
     NO_RESET, NO_RANGE},
    {"MODE_MAXH2C", ERO_REG_MODE_MAXH2C, RW, FIELDS(ERO_MODE_MAXH2C_MASK), NO_RESET, NO_RANGE},
    {"MODE_ICD", ERO_REG_MODE_ICD, RW, FIELDS(ERO_MODE_ICD_MASK), NO_RESET, NO_RANGE},
    {"MODE_MSS", ERO_REG_MODE_MSS, RW, FIELDS(ERO_MODE_MSS_MASK), NO_RESET, NO_RANGE},
    {"MODE_G", ERO_REG_MODE_G, RW, FIELDS(ERO_MODE_G_MASK), NO_RESET, NO_RANGE},
    {"MODE_K", ERO_REG_MODE_K, RW, FIELDS(ERO_MODE_K_MASK), NO_RESET, NO_RANGE},
    {"MODE_CMD", ERO_REG_MODE_CMD, CMD,
     FIELDS(ERO_MODE_CMD_BUSY | ERO_MODE_CMD_REFUSED | ERO_MODE_CMD_REASON_MASK), NO_RESET,
     NO_RANGE},
    {"GUAR_FREE", ERO_REG_GUAR_FREE, RO, FIELDS(ERO_GUAR_FREE_MASK), NO_RESET, NO_RANGE},
    {"FENCE", ERO_REG_FENCE, WO, FIELDS(ERO_FENCE_CONN_MASK), NO_RESET, NO_RANGE},
    {"CONN_STATUS", ERO_REG_CONN_STATUS, RO,
     FIELDS(ERO_CONN_STATUS_ENABLED | ERO_CONN_STATUS_FENCING | ERO_CONN_STATUS_FENCED |
            ERO_CONN_STATUS_CLOSED | ERO_CONN_STATUS_REPORTED),
     NO_RESET, NO_RANGE},
    {"DIGEST_ERRS", ERO_REG_DIGEST_ERRS, RO,
     FIELDS(ERO_DIGEST_ERRS_HDGST_MASK | ERO_DIGEST_ERRS_DDGST_MASK), NO_RESET, NO_RANGE},
    {"FAULT_STATUS", ERO_REG_FAULT_STATUS, RO, FIELDS(ERO_FAULT_STATUS_COUNT_MASK), NO_RESET,
     NO_RANGE},
    {"FAULT_HEAD", ERO_REG_FAULT_HEAD, RO,
     FIELDS(ERO_FAULT_HEAD_CONN_MASK | ERO_FAULT_HEAD_CODE_MASK | ERO_FAULT_HEAD_VALID), NO_RESET,
     NO_RANGE},
    {"FAULT_POP", ERO_REG_FAULT_POP, WO, NO_FIELDS, NO_RESET, NO_RANGE},
    {"ERR_STATUS", ERO_REG_ERR_STATUS, RO, FIELDS(ERO_ERR_STATUS_COUNT_MASK), NO_RESET, NO_RANGE},
    {"ERR_HEAD", ERO_REG_ERR_HEAD, RO,
     FIELDS(ERO_ERR_HEAD_CONN_MASK | ERO_ERR_HEAD_CODE_MASK | ERO_ERR_HEAD_FATAL |
            ERO_ERR_HEAD_VALID),
     NO_RESET, NO_RANGE},
    {"ERR_TAG", ERO_REG_ERR_TAG, RO, FIELDS(ERO_ERR_TAG_MASK), NO_RESET, NO_RANGE},
    {"ERR_POP", ERO_REG_ERR_POP, WO, NO_FIELDS, NO_RESET, NO_RANGE},
    {"ERR_OVERFLOW", ERO_REG_ERR_OVERFLOW, CLEAR, FIELDS(ERO_ERR_OVERFLOW_MASK), NO_RESET,
     NO_RANGE},
    {"IRQ_STATUS", ERO_REG_IRQ_STATUS, RO, FIELDS(ERO_IRQ_EXQ | ERO_IRQ_FAULT | ERO_IRQ_ERR),
     NO_RESET, NO_RANGE},
    {"IRQ_ENABLE", ERO_REG_IRQ_ENABLE, RW, FIELDS(ERO_IRQ_EXQ | ERO_IRQ_FAULT | ERO_IRQ_ERR),
     RESET(ERO_IRQ_ENABLE_RESET), NO_RANGE},
    {"EXQ_STATUS", ERO_REG_EXQ_STATUS, RO,
     FIELDS(ERO_EXQ_STATUS_CONN_MASK | ERO_EXQ_STATUS_LEN_MASK | ERO_EXQ_STATUS_RECORDS_MASK |
            ERO_EXQ_STATUS_VALID),
     NO_RESET, NO_RANGE},
    {"EXQ_POP", ERO_REG_EXQ_POP, WO, NO_FIELDS, NO_RESET, NO_RANGE},
};

static const char *access_name(enum access access) {
  switch (access) {
    case RO:
      return "RO";
    case RW:
      return "RW";
    case WO:
      return "WO";
    case CMD:
      return "CMD";
    default:
      return "CLEAR";
  }
}

/* A column that the header leaves open is printed as a dash */
static void column(int present, unsigned long value) {
  if (present)
    printf(" 0x%08lx", value & 0xFFFFFFFFul);
  else
    printf(" -");
}

static void line(const struct reg *reg) {
  printf("%s 0x%03x %s", reg->name, reg->address, access_name(reg->access));
  column(reg->has_fields, reg->fields);
  column(reg->has_reset, reg->reset);
  column(reg->has_range, reg->low);
  column(reg->has_range, reg->high);
  printf("\n");
}

int main(void) {
  unsigned i;
  printf("# name address access fields reset low high\n");
  for (i = 0; i < sizeof regs / sizeof regs[0]; i++) line(&regs[i]);
  for (i = 0; i < ERO_EXQ_DATA_WORDS; i++) {
    struct reg word = {0, 0, RO, FIELDS(0xFFFFFFFFul), NO_RESET, NO_RANGE};
    char name[16];
    sprintf(name, "EXQ_DATA%u", i);
    word.name = name;
    word.address = ERO_REG_EXQ_DATA_WORD(i);
    line(&word);
  }
  return 0;
}
