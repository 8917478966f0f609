/* Register list of sw/srr_regs.h */

#include <stdio.h>

#include "srr_regs.h"

/* Print one offset with its reset value, or - where the header gives none */
static void reg(unsigned offset, const char *name)
{
  printf("%03x - %s\n", offset, name);
}

static void reg_reset(unsigned offset, unsigned reset, const char *name)
{
  printf("%03x %08x %s\n", offset, reset, name);
}

int main(void)
{
  unsigned index;

  reg_reset(SRR_ID_OFFSET, SRR_ID_VALUE, "ID");
  reg(SRR_CTRL_OFFSET, "CTRL");
  reg(SRR_COMMAND_OFFSET, "COMMAND");
  reg(SRR_STATUS_OFFSET, "STATUS");
  reg_reset(SRR_INTERVAL_OFFSET, SRR_INTERVAL_RESET, "INTERVAL");
  reg_reset(SRR_WATERMARK_OFFSET, SRR_WATERMARK_RESET, "WATERMARK");
  reg_reset(SRR_RETRY_LIMIT_OFFSET, SRR_RETRY_LIMIT_RESET, "RETRY_LIMIT");
  reg(SRR_OCCUPANCY_OFFSET, "OCCUPANCY");
  for (index = 0; index < 2u; index++) {
    reg(SRR_BOOT_ADDR_OFFSET(index), "BOOT_ADDR");
  }
  for (index = 0; index < SRR_NUM_REGIONS; index++) {
    reg(SRR_REGION_BASE_OFFSET(index), "REGION_BASE");
    reg(SRR_REGION_SIZE_OFFSET(index), "REGION_SIZE");
  }
  reg(SRR_ERR_INFO_OFFSET, "ERR_INFO");
  reg(SRR_ERR_ADDR_OFFSET, "ERR_ADDR");
  reg(SRR_ERR_COUNT_OFFSET, "ERR_COUNT");
  reg(SRR_IRQ_STATUS_OFFSET, "IRQ_STATUS");
  reg_reset(SRR_IRQ_ENABLE_OFFSET, SRR_IRQ_ENABLE_RESET, "IRQ_ENABLE");
  for (index = 0; index < 3u; index++) {
    reg(SRR_ST_J_PATTERN_OFFSET(index), "ST_J_PATTERN");
  }
  reg(SRR_ST_J_FLIP_OFFSET, "ST_J_FLIP");
  reg(SRR_ST_C_PATTERN_OFFSET, "ST_C_PATTERN");
  reg(SRR_ST_C_FLIP_OFFSET, "ST_C_FLIP");
  reg(SRR_ST_CMP_PATTERN_OFFSET, "ST_CMP_PATTERN");
  reg(SRR_ST_CMP_FLIP_OFFSET, "ST_CMP_FLIP");
  reg(SRR_ST_REQ_PATTERN_OFFSET, "ST_REQ_PATTERN");
  reg(SRR_ST_REQ_FLIP_OFFSET, "ST_REQ_FLIP");
  for (index = 0; index < SRR_ST_RESULT_SLOTS; index++) {
    reg(SRR_ST_J_RESULT_OFFSET(index), "ST_J_RESULT");
    reg(SRR_ST_C_RESULT_OFFSET(index), "ST_C_RESULT");
  }
  reg(SRR_ST_CMP_RESULT_OFFSET, "ST_CMP_RESULT");
  reg(SRR_ST_REQ_RESULT_OFFSET, "ST_REQ_RESULT");
  reg(SRR_ST_TAG_COMMAND_OFFSET, "ST_TAG_COMMAND");
  reg(SRR_ST_TAG_STATUS_OFFSET, "ST_TAG_STATUS");
  for (index = 0; index < 2u; index++) {
    reg(SRR_CNT_COMMIT_OFFSET(index), "CNT_COMMIT");
  }
  for (index = SRR_VP_INTERVAL; index <= SRR_VP_FORCE; index++) {
    reg(SRR_CNT_VP_OFFSET(index), "CNT_VP");
  }
  for (index = SRR_ERR_COMMIT_MISMATCH; index <= SRR_ERR_DEVICE_REPLAY; index++) {
    /* Causes that never start a rollback have no counter */
    if (index >= SRR_ERR_JOURNAL_STATE && index <= SRR_ERR_SYSTEM_WINDOW) {
      continue;
    }
    reg(SRR_CNT_RB_OFFSET(index), "CNT_RB");
  }
  reg(SRR_CNT_CORRECTED_OFFSET, "CNT_CORRECTED");
  reg(SRR_CNT_UNCORRECTABLE_OFFSET, "CNT_UNCORRECTABLE");
  reg(SRR_CNT_SLVERR_OFFSET, "CNT_SLVERR");
  for (index = 0; index < 2u; index++) {
    reg(SRR_CNT_FULL_STALL_OFFSET(index), "CNT_FULL_STALL");
  }
  reg(SRR_PEAK_OCCUPANCY_OFFSET, "PEAK_OCCUPANCY");
  return 0;
}
