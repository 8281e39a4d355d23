#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "mh_bdm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  uint32_t base;
  uint32_t stride;
  uint32_t count;
  uint32_t rw_mask;
  int has_reset;
  uint32_t reset;
} mh_reg_desc_t;

typedef struct {
  const char *name;
  int word;
  uint32_t mask;
  int shift;
} mh_field_desc_t;

typedef struct {
  const char *name;
  uint32_t value;
} mh_const_desc_t;

#define ONE(name, addr, rw, has, rst) {name, addr, 0u, 1u, rw, has, rst}
#define CAR(name, macro, rw, rst) \
  {name, macro(0), macro(1) - macro(0), MH_N_CARRIERS, rw, 1, rst}
#define TABLE(name, macro, count, rw) {name, macro(0), macro(1) - macro(0), count, rw, 0, 0u}

static const mh_reg_desc_t mh_regs[] = {
    ONE("ID", MH_ID, 0u, 1, MH_ID_RESET),
    ONE("BUILD", MH_BUILD, 0u, 0, 0u),
    ONE("CTRL", MH_CTRL, MH_CTRL_ENABLE_MASK, 1, MH_CTRL_RESET),
    ONE("STATUS", MH_STATUS, 0u, 0, MH_STATUS_RESET),
    ONE("IRQ_STATUS", MH_IRQ_STATUS, 0u, 1, MH_IRQ_STATUS_RESET),
    ONE("IRQ_ENABLE", MH_IRQ_ENABLE, MH_IRQ_ALL_MASK, 1, MH_IRQ_ENABLE_RESET),
    ONE("TIME", MH_TIME, 0u, 0, MH_TIME_RESET),
    ONE("QUEUE_LEVEL", MH_QUEUE_LEVEL, 0u, 0, MH_QUEUE_LEVEL_RESET),
    ONE("DESC_BASE_LO", MH_DESC_BASE_LO, MH_DESC_BASE_LO_MASK, 1, MH_DESC_BASE_LO_RESET),
    ONE("DESC_BASE_HI", MH_DESC_BASE_HI, MH_DESC_BASE_HI_MASK, 1, MH_DESC_BASE_HI_RESET),
    ONE("DESC_SIZE", MH_DESC_SIZE, MH_DESC_SIZE_MASK, 1, MH_DESC_SIZE_RESET),
    ONE("DESC_PROD", MH_DESC_PROD, MH_DESC_PROD_MASK, 1, MH_DESC_PROD_RESET),
    ONE("DESC_CONS", MH_DESC_CONS, 0u, 1, MH_DESC_CONS_RESET),
    ONE("CPL_BASE_LO", MH_CPL_BASE_LO, MH_CPL_BASE_LO_MASK, 1, MH_CPL_BASE_LO_RESET),
    ONE("CPL_BASE_HI", MH_CPL_BASE_HI, MH_CPL_BASE_HI_MASK, 1, MH_CPL_BASE_HI_RESET),
    ONE("CPL_SIZE", MH_CPL_SIZE, MH_CPL_SIZE_MASK, 1, MH_CPL_SIZE_RESET),
    ONE("CPL_PROD", MH_CPL_PROD, 0u, 1, MH_CPL_PROD_RESET),
    ONE("CPL_CONS", MH_CPL_CONS, MH_CPL_CONS_MASK, 1, MH_CPL_CONS_RESET),
    ONE("HARQ_BASE_LO", MH_HARQ_BASE_LO, MH_HARQ_BASE_LO_MASK, 1, MH_HARQ_BASE_LO_RESET),
    ONE("HARQ_BASE_HI", MH_HARQ_BASE_HI, MH_HARQ_BASE_HI_MASK, 1, MH_HARQ_BASE_HI_RESET),
    ONE("HARQ_STRIDE", MH_HARQ_STRIDE, MH_HARQ_STRIDE_MASK, 1, MH_HARQ_STRIDE_RESET),
    ONE("HARQ_SIZE", MH_HARQ_SIZE, MH_HARQ_SIZE_MASK, 1, MH_HARQ_SIZE_RESET),
    ONE("PROC_CMD", MH_PROC_CMD, 0u, 0, MH_PROC_CMD_RESET),
    ONE("PROC_STATUS", MH_PROC_STATUS, 0u, 1, MH_PROC_STATUS_RESET),
    ONE("PROC_TB_SIZE", MH_PROC_TB_SIZE, 0u, 1, MH_PROC_TB_SIZE_RESET),
    ONE("DEC_CTRL", MH_DEC_CTRL,
        MH_DEC_CTRL_ITER_CAP_MASK | MH_DEC_CTRL_EXT_SCALE_MASK | MH_DEC_CTRL_EARLY_STOP_MASK, 1,
        MH_DEC_CTRL_RESET),
    ONE("DEC_WATCHDOG", MH_DEC_WATCHDOG, MH_DEC_WATCHDOG_MASK, 1, MH_DEC_WATCHDOG_RESET),
    /* the arm bit clears itself, so only the memory select reads back */
    ONE("PARITY_INJECT", MH_PARITY_INJECT, MH_PARITY_INJECT_MEMORY_MASK, 1,
        MH_PARITY_INJECT_RESET),
    CAR("CAR_CTRL", MH_CAR_CTRL, MH_CAR_CTRL_ENABLE_MASK, MH_CAR_CTRL_RESET),
    CAR("CAR_CP", MH_CAR_CP, MH_CAR_CP_LONG_MASK | MH_CAR_CP_SHORT_MASK, MH_CAR_CP_RESET),
    CAR("CAR_TOFF", MH_CAR_TOFF, MH_CAR_TOFF_MASK, MH_CAR_TOFF_RESET),
    CAR("CAR_NCO", MH_CAR_NCO, 0xFFFFFFFFu, MH_CAR_NCO_RESET),
    CAR("CAR_GAP", MH_CAR_GAP, MH_CAR_GAP_MASK, MH_CAR_GAP_RESET),
    CAR("CAR_STATUS", MH_CAR_STATUS, 0u, MH_CAR_STATUS_RESET),
    CAR("CAR_SUBFRAME", MH_CAR_SUBFRAME, 0u, MH_CAR_SUBFRAME_RESET),
    ONE("STAT_JOBS", MH_STAT_JOBS, 0u, 1, 0u),
    ONE("STAT_CRC_FAIL", MH_STAT_CRC_FAIL, 0u, 1, 0u),
    ONE("STAT_KILLED", MH_STAT_KILLED, 0u, 1, 0u),
    ONE("STAT_CB", MH_STAT_CB, 0u, 1, 0u),
    ONE("CRC_POLY_A", MH_CRC_POLY_A, MH_CRC_POLY_MASK, 1, MH_CRC_POLY_A_RESET),
    ONE("CRC_POLY_B", MH_CRC_POLY_B, MH_CRC_POLY_MASK, 1, MH_CRC_POLY_B_RESET),
    ONE("CRC_INIT_A", MH_CRC_INIT_A, MH_CRC_INIT_MASK, 1, MH_CRC_INIT_A_RESET),
    ONE("CRC_INIT_B", MH_CRC_INIT_B, MH_CRC_INIT_MASK, 1, MH_CRC_INIT_B_RESET),
    TABLE("RV_COL", MH_RV_COL, MH_N_RV, MH_RV_COL_MASK),
    TABLE("COLPERM", MH_COLPERM, MH_N_COLPERM, MH_COLPERM_MASK),
    TABLE("SEED", MH_SEED, MH_N_SEEDS, MH_SEED_MASK),
    TABLE("QPP", MH_QPP, MH_N_QPP, MH_QPP_F1_MASK | MH_QPP_F2_MASK),
};

#define FIELD(word, prefix, name) {#prefix "_" #name, word, MH_##prefix##_##name##_MASK, MH_##prefix##_##name##_SHIFT}
#define DESC(name) FIELD(MH_DESC_##name##_WORD, DESC, name)
#define CPLF(name) FIELD(MH_CPL_##name##_WORD, CPL, name)
#define REGF(prefix, name) FIELD(-1, prefix, name)

static const mh_field_desc_t mh_fields[] = {
    DESC(OPCODE), DESC(CARRIER), DESC(MODULATION), DESC(RV), DESC(NDI), DESC(TAG),
    DESC(HARQ_PROC), DESC(SUBFRAME), DESC(SEED_IDX), DESC(RB_START), DESC(NUM_RB),
    DESC(ZC_ROOT), DESC(N_CS), DESC(TB_SIZE), DESC(DEADLINE), DESC(OUT_ADDR_LO),
    DESC(OUT_ADDR_HI), DESC(IN_ADDR_HI), DESC(IN_ADDR_LO),
    CPLF(STATUS), CPLF(SLOT), CPLF(DESC_INDEX), CPLF(FLAGS), CPLF(HARQ_PROC), CPLF(SUBFRAME),
    CPLF(CB_CRC_OK), CPLF(NUM_CB), CPLF(MAX_ITER), CPLF(NOISE_VAR), CPLF(TIMING_OFFSET),
    CPLF(FINISH_TIME),
    REGF(BUILD, ENABLE_256QAM), REGF(BUILD, ENABLE_ENC), REGF(BUILD, N_ENGINES),
    REGF(BUILD, LOG2_N_PROCESSES), REGF(BUILD, N_JOB_SLOTS),
    REGF(CTRL, ENABLE), REGF(CTRL, RESUME),
    REGF(STATUS, INIT_DONE), REGF(STATUS, CPL_HALTED), REGF(STATUS, IDLE),
    REGF(IRQ, CPL), REGF(IRQ, CPL_HALT), REGF(IRQ, OVERRUN), REGF(IRQ, UNDERRUN),
    REGF(IRQ, PARITY), REGF(IRQ, PROC_DONE), REGF(IRQ, DESC_ERROR),
    REGF(PROC_CMD, PROC), REGF(PROC_CMD, OP),
    REGF(PROC_STATUS, BUSY), REGF(PROC_STATUS, VALID), REGF(PROC_STATUS, OWNED),
    REGF(PROC_STATUS, OWNER), REGF(PROC_STATUS, NDI), REGF(PROC_STATUS, DISABLED),
    REGF(PROC_STATUS, ERROR_MARK), REGF(PROC_STATUS, INVALIDATE),
    REGF(DEC_CTRL, ITER_CAP), REGF(DEC_CTRL, EXT_SCALE), REGF(DEC_CTRL, EARLY_STOP),
    REGF(PARITY_INJECT, MEMORY), REGF(PARITY_INJECT, ARM),
    REGF(CAR_CTRL, ENABLE), REGF(CAR_CTRL, ABORT),
    REGF(CAR_CP, LONG), REGF(CAR_CP, SHORT),
    REGF(CAR_STATUS, OVERRUN), REGF(CAR_STATUS, UNDERRUN),
    REGF(CAR_SUBFRAME, NUMBER), REGF(CAR_SUBFRAME, VALID),
    REGF(QPP, F1), REGF(QPP, F2),
};

#define CONST(name) {#name, MH_##name}

static const mh_const_desc_t mh_consts[] = {
    CONST(ID_VALUE), CONST(BUILD_DEFAULT), CONST(IRQ_ALL_MASK), CONST(RING_ENTRY_BYTES), CONST(RING_LOG2_MIN),
    CONST(RING_LOG2_MAX), CONST(DESC_WORDS), CONST(CPL_WORDS), CONST(HARQ_CB_BYTES),
    CONST(OPCODE_DECODE), CONST(OPCODE_ENCODE),
    CONST(ST_OK), CONST(ST_CRC_FAIL), CONST(ST_ILLEGAL), CONST(ST_PROCESS_BUSY),
    CONST(ST_DESC_ERROR), CONST(ST_FRONT_END_ERROR), CONST(ST_LATE), CONST(ST_DECODER_TIMEOUT),
    CONST(ST_PARITY_ERROR), CONST(ST_OUTPUT_ERROR), CONST(ST_ABORTED),
    CONST(ST_INPUT_ERROR),
    CONST(FLAG_FETCH_ERROR), CONST(FLAG_WRITE_ERROR), CONST(FLAG_NO_STORED_DATA),
    CONST(FLAG_RETX), CONST(FLAG_DISABLED), CONST(FLAG_RETRIED), CONST(FLAG_ALL_ZERO),
    CONST(PROC_OP_READ), CONST(PROC_OP_FLUSH), CONST(PROC_OP_DISABLE), CONST(PROC_OP_ENABLE),
};

#define COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

static int mh_errors;

static void mh_unknown(const char *what, const char *name)
{
  mh_errors++;
  printf("mh_regs_dpi: unknown %s '%s'\n", what, name ? name : "(null)");
}

static const mh_reg_desc_t *mh_find_reg(const char *name)
{
  for (int i = 0; name && i < COUNT(mh_regs); i++)
    if (strcmp(mh_regs[i].name, name) == 0) return &mh_regs[i];
  return NULL;
}

static const mh_field_desc_t *mh_find_field(const char *name)
{
  for (int i = 0; name && i < COUNT(mh_fields); i++)
    if (strcmp(mh_fields[i].name, name) == 0) return &mh_fields[i];
  return NULL;
}

int mh_reg_addr(const char *name, int index)
{
  const mh_reg_desc_t *reg = mh_find_reg(name);
  if (!reg || index < 0 || (uint32_t)index >= reg->count) return -1;
  return (int)(reg->base + reg->stride * (uint32_t)index);
}

int mh_reg_count(const char *name)
{
  const mh_reg_desc_t *reg = mh_find_reg(name);
  if (!reg) {
    mh_unknown("register", name);
    return 0;
  }
  return (int)reg->count;
}

int mh_reg_rw_mask(const char *name)
{
  const mh_reg_desc_t *reg = mh_find_reg(name);
  if (!reg) {
    mh_unknown("register", name);
    return 0;
  }
  return (int)reg->rw_mask;
}

int mh_reg_reset(const char *name, int *value)
{
  const mh_reg_desc_t *reg = mh_find_reg(name);
  *value = 0;
  if (!reg) {
    mh_unknown("register", name);
    return -1;
  }
  *value = (int)reg->reset;
  return reg->has_reset;
}

int mh_reg_expect(const char *name, int written)
{
  const mh_reg_desc_t *reg = mh_find_reg(name);
  uint32_t value;
  if (!reg) {
    mh_unknown("register", name);
    return 0;
  }
  value = (uint32_t)written & reg->rw_mask;
  /* an iteration cap of 0 reads back as 1 */
  if (reg->base == MH_DEC_CTRL && MH_FIELD_GET(value, MH_DEC_CTRL_ITER_CAP) == 0u)
    value |= MH_FIELD_PUT(1u, MH_DEC_CTRL_ITER_CAP);
  return (int)value;
}

int mh_field_get(const char *name, int value)
{
  const mh_field_desc_t *field = mh_find_field(name);
  if (!field) {
    mh_unknown("field", name);
    return 0;
  }
  return (int)(((uint32_t)value & field->mask) >> field->shift);
}

int mh_field_put(const char *name, int value)
{
  const mh_field_desc_t *field = mh_find_field(name);
  if (!field) {
    mh_unknown("field", name);
    return 0;
  }
  return (int)(((uint32_t)value << field->shift) & field->mask);
}

int mh_field_mask(const char *name)
{
  const mh_field_desc_t *field = mh_find_field(name);
  if (!field) {
    mh_unknown("field", name);
    return 0;
  }
  return (int)field->mask;
}

int mh_field_word(const char *name)
{
  const mh_field_desc_t *field = mh_find_field(name);
  if (!field || field->word < 0) {
    mh_unknown("word field", name);
    return 0;
  }
  return field->word;
}

int mh_const(const char *name)
{
  for (int i = 0; name && i < COUNT(mh_consts); i++)
    if (strcmp(mh_consts[i].name, name) == 0) return (int)mh_consts[i].value;
  mh_unknown("constant", name);
  return 0;
}

int mh_ring_index_mask(int log2_size) { return (int)MH_RING_INDEX_MASK((uint32_t)log2_size); }

int mh_ring_slot(int index, int log2_size) { return (int)MH_RING_SLOT(index, (uint32_t)log2_size); }

int mh_ring_empty(int prod, int cons, int log2_size)
{
  return MH_RING_EMPTY(prod, cons, (uint32_t)log2_size) ? 1 : 0;
}

int mh_ring_full(int prod, int cons, int log2_size)
{
  return MH_RING_FULL(prod, cons, (uint32_t)log2_size) ? 1 : 0;
}

int mh_qpp_size(int index) { return (int)mh_qpp_block_size((uint32_t)index); }

int mh_dpi_errors(void) { return mh_errors; }

#ifdef __cplusplus
}
#endif
