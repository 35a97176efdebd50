#include "../../../include/fer_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_ENTRIES 64

typedef struct {
  const char *name;
  unsigned offset;
  unsigned reset;
  unsigned rw_mask;
} reg_entry_t;

static reg_entry_t entries[MAX_ENTRIES];
static int entry_count;

static void add(const char *name, unsigned offset, unsigned reset, unsigned rw_mask) {
  if (entry_count < MAX_ENTRIES) {
    entries[entry_count].name = name;
    entries[entry_count].offset = offset;
    entries[entry_count].reset = reset;
    entries[entry_count].rw_mask = rw_mask;
    entry_count++;
  }
}

static const char *const lane_names[8] = {
    "CNT_CORRECTED_0", "CNT_CORRECTED_1", "CNT_CORRECTED_2", "CNT_CORRECTED_3",
    "CNT_CORRECTED_4", "CNT_CORRECTED_5", "CNT_CORRECTED_6", "CNT_CORRECTED_7"};

/* every register the header names, for one build */
int fer_regs_load(int lanes, int depth) {
  int lane;
  entry_count = 0;

  add("ID", FER_ID_OFFSET, FER_ID_RESET, 0);
  add("BUILD", FER_BUILD_OFFSET, FER_BUILD_RESET(lanes, depth), 0);
  add("CTRL", FER_CTRL_OFFSET, FER_CTRL_RESET, FER_CTRL_LINK_EN_MASK);
  add("COMMAND", FER_COMMAND_OFFSET, FER_COMMAND_RESET, 0);
  add("RCFG_MAP", FER_RCFG_MAP_OFFSET, FER_RCFG_MAP_RESET, FER_RCFG_MAP_MAP_MASK);
  add("LANE_EN", FER_LANE_EN_OFFSET, FER_LANE_EN_RESET(lanes), FER_LANE_EN_LANES_MASK(lanes));
  add("SWITCH_MARGIN", FER_SWITCH_MARGIN_OFFSET, FER_SWITCH_MARGIN_RESET,
      FER_SWITCH_MARGIN_FLITS_MASK);
  add("RECOVERY_DELAY", FER_RECOVERY_DELAY_OFFSET, FER_RECOVERY_DELAY_RESET,
      FER_RECOVERY_DELAY_CYCLES_MASK);
  add("FENCE_TIMEOUT", FER_FENCE_TIMEOUT_OFFSET, FER_FENCE_TIMEOUT_RESET,
      FER_FENCE_TIMEOUT_CYCLES_MASK);
  add("RESYNC_TIMEOUT", FER_RESYNC_TIMEOUT_OFFSET, FER_RESYNC_TIMEOUT_RESET,
      FER_RESYNC_TIMEOUT_CYCLES_MASK);
  add("HEALTH_THRESHOLD", FER_HEALTH_THRESHOLD_OFFSET, FER_HEALTH_THRESHOLD_RESET,
      FER_HEALTH_THRESHOLD_SYMBOLS_MASK);
  add("BUCKET_FLITS", FER_BUCKET_FLITS_OFFSET, FER_BUCKET_FLITS_RESET,
      FER_BUCKET_FLITS_FLITS_MASK);
  add("LIMIT_REQ", FER_LIMIT_REQ_OFFSET, FER_LIMIT_REQ_RESET(depth), FER_LIMIT_SLOTS_MASK);
  add("LIMIT_RSP", FER_LIMIT_RSP_OFFSET, FER_LIMIT_RSP_RESET(depth), FER_LIMIT_SLOTS_MASK);
  add("LIMIT_FLUSH", FER_LIMIT_FLUSH_OFFSET, FER_LIMIT_FLUSH_RESET(depth), FER_LIMIT_SLOTS_MASK);
  add("ACTIVE_HEALTH_THRESHOLD", FER_ACTIVE_HEALTH_THRESHOLD_OFFSET, FER_HEALTH_THRESHOLD_RESET,
      0);
  add("ACTIVE_BUCKET_FLITS", FER_ACTIVE_BUCKET_FLITS_OFFSET, FER_BUCKET_FLITS_RESET, 0);
  add("ACTIVE_LIMIT_REQ", FER_ACTIVE_LIMIT_REQ_OFFSET, FER_LIMIT_REQ_RESET(depth), 0);
  add("ACTIVE_LIMIT_RSP", FER_ACTIVE_LIMIT_RSP_OFFSET, FER_LIMIT_RSP_RESET(depth), 0);
  add("ACTIVE_LIMIT_FLUSH", FER_ACTIVE_LIMIT_FLUSH_OFFSET, FER_LIMIT_FLUSH_RESET(depth), 0);
  add("ERR_LOG", FER_ERR_LOG_OFFSET, FER_ERR_LOG_RESET, 0);
  add("ERR_SYNDROME", FER_ERR_SYNDROME_OFFSET, FER_ERR_SYNDROME_RESET, 0);
  add("ERR_COUNT", FER_ERR_COUNT_OFFSET, FER_ERR_COUNT_RESET, 0);
  add("CAUSE_LOG", FER_CAUSE_LOG_OFFSET, FER_CAUSE_LOG_RESET, 0);
  add("IRQ_STATUS", FER_IRQ_STATUS_OFFSET, FER_IRQ_STATUS_RESET, 0);
  add("IRQ_ENABLE", FER_IRQ_ENABLE_OFFSET, FER_IRQ_ENABLE_RESET, FER_IRQ_ALL_MASK);
  add("CNT_TX_FLITS", FER_CNT_TX_FLITS_OFFSET, FER_CNT_RESET, 0);
  add("CNT_TX_NOP", FER_CNT_TX_NOP_OFFSET, FER_CNT_RESET, 0);
  add("CNT_TX_CONTROL", FER_CNT_TX_CONTROL_OFFSET, FER_CNT_RESET, 0);
  add("CNT_TX_SLOTS_REQ", FER_CNT_TX_SLOTS_REQ_OFFSET, FER_CNT_RESET, 0);
  add("CNT_TX_SLOTS_RSP", FER_CNT_TX_SLOTS_RSP_OFFSET, FER_CNT_RESET, 0);
  add("CNT_TX_SLOTS_FLUSH", FER_CNT_TX_SLOTS_FLUSH_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RX_FLITS", FER_CNT_RX_FLITS_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RX_NOP", FER_CNT_RX_NOP_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RX_CONTROL", FER_CNT_RX_CONTROL_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RX_SLOTS_REQ", FER_CNT_RX_SLOTS_REQ_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RX_SLOTS_RSP", FER_CNT_RX_SLOTS_RSP_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RX_SLOTS_FLUSH", FER_CNT_RX_SLOTS_FLUSH_OFFSET, FER_CNT_RESET, 0);
  add("CNT_UNCORRECTABLE", FER_CNT_UNCORRECTABLE_OFFSET, FER_CNT_RESET, 0);
  add("CNT_CRC", FER_CNT_CRC_OFFSET, FER_CNT_RESET, 0);
  add("CNT_SEQ", FER_CNT_SEQ_OFFSET, FER_CNT_RESET, 0);
  add("CNT_VIRAL", FER_CNT_VIRAL_OFFSET, FER_CNT_RESET, 0);
  add("CNT_PROTOCOL", FER_CNT_PROTOCOL_OFFSET, FER_CNT_RESET, 0);
  add("CNT_EPISODES", FER_CNT_EPISODES_OFFSET, FER_CNT_RESET, 0);
  add("CNT_DISCARDED", FER_CNT_DISCARDED_OFFSET, FER_CNT_RESET, 0);
  add("CNT_SWITCHES", FER_CNT_SWITCHES_OFFSET, FER_CNT_RESET, 0);
  add("CNT_RECOVERY", FER_CNT_RECOVERY_OFFSET, FER_CNT_RESET, 0);
  add("CNT_DEGRADE", FER_CNT_DEGRADE_OFFSET, FER_CNT_RESET, 0);
  for (lane = 0; lane < lanes && lane < 8; lane++) {
    add(lane_names[lane], FER_CNT_CORRECTED_OFFSET(lane), FER_CNT_RESET, 0);
  }
  return entry_count;
}

const char *fer_regs_name(int index) {
  return (index >= 0 && index < entry_count) ? entries[index].name : "";
}

int fer_regs_offset(int index) {
  return (index >= 0 && index < entry_count) ? (int)entries[index].offset : -1;
}

int fer_regs_reset(int index) {
  return (index >= 0 && index < entry_count) ? (int)entries[index].reset : 0;
}

int fer_regs_rw_mask(int index) {
  return (index >= 0 && index < entry_count) ? (int)entries[index].rw_mask : 0;
}

#ifdef __cplusplus
}
#endif
