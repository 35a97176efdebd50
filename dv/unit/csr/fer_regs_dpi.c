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
  unsigned w1c_mask;
} reg_entry_t;

static reg_entry_t entries[MAX_ENTRIES];
static int entry_count;

static void add(const char *name, unsigned offset, unsigned reset, unsigned rw_mask) {
  if (entry_count < MAX_ENTRIES) {
    entries[entry_count].name = name;
    entries[entry_count].offset = offset;
    entries[entry_count].reset = reset;
    entries[entry_count].rw_mask = rw_mask;
    entries[entry_count].w1c_mask = 0;
    entry_count++;
  }
}

/* write-1-to-clear bits of the register added last */
static void w1c(unsigned mask) {
  if (entry_count > 0) {
    entries[entry_count - 1].w1c_mask = mask;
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
  add("LANE_STATUS", FER_LANE_STATUS_OFFSET, FER_LANE_STATUS_RESET(lanes), 0);
  add("EVENT_STATUS", FER_EVENT_STATUS_OFFSET, FER_EVENT_STATUS_RESET, 0);
  w1c(FER_EVENT_STATUS_SWITCH_DROPPED_MASK);
  add("ERR_LOG", FER_ERR_LOG_OFFSET, FER_ERR_LOG_RESET, 0);
  w1c(FER_ERR_LOG_VALID_MASK);
  add("ERR_SYNDROME", FER_ERR_SYNDROME_OFFSET, FER_ERR_SYNDROME_RESET, 0);
  add("ERR_COUNT", FER_ERR_COUNT_OFFSET, FER_ERR_COUNT_RESET, 0);
  add("CAUSE_LOG", FER_CAUSE_LOG_OFFSET, FER_CAUSE_LOG_RESET, 0);
  w1c(FER_CAUSE_LOG_VALID_MASK);
  add("IRQ_STATUS", FER_IRQ_STATUS_OFFSET, FER_IRQ_STATUS_RESET, 0);
  w1c(FER_IRQ_ALL_MASK);
  add("IRQ_ENABLE", FER_IRQ_ENABLE_OFFSET, FER_IRQ_ENABLE_RESET, FER_IRQ_ALL_MASK);
  add("CNT_TX_FLITS", FER_CNT_TX_FLITS_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_TX_NOP", FER_CNT_TX_NOP_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_TX_CONTROL", FER_CNT_TX_CONTROL_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_TX_SLOTS_REQ", FER_CNT_TX_SLOTS_REQ_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_TX_SLOTS_RSP", FER_CNT_TX_SLOTS_RSP_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_TX_SLOTS_FLUSH", FER_CNT_TX_SLOTS_FLUSH_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RX_FLITS", FER_CNT_RX_FLITS_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RX_NOP", FER_CNT_RX_NOP_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RX_CONTROL", FER_CNT_RX_CONTROL_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RX_SLOTS_REQ", FER_CNT_RX_SLOTS_REQ_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RX_SLOTS_RSP", FER_CNT_RX_SLOTS_RSP_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RX_SLOTS_FLUSH", FER_CNT_RX_SLOTS_FLUSH_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_UNCORRECTABLE", FER_CNT_UNCORRECTABLE_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_CRC", FER_CNT_CRC_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_SEQ", FER_CNT_SEQ_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_VIRAL", FER_CNT_VIRAL_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_PROTOCOL", FER_CNT_PROTOCOL_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_EPISODES", FER_CNT_EPISODES_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_DISCARDED", FER_CNT_DISCARDED_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_SWITCHES", FER_CNT_SWITCHES_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_RECOVERY", FER_CNT_RECOVERY_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  add("CNT_DEGRADE", FER_CNT_DEGRADE_OFFSET, FER_CNT_RESET, 0);
  w1c(0xffffffffu);
  for (lane = 0; lane < lanes && lane < 8; lane++) {
    add(lane_names[lane], FER_CNT_CORRECTED_OFFSET(lane), FER_CNT_RESET, 0);
    w1c(0xffffffffu);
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

int fer_regs_w1c_mask(int index) {
  return (index >= 0 && index < entry_count) ? (int)entries[index].w1c_mask : 0;
}

/* one interrupt cause by its bit, or all of them for a negative cause */
int fer_regs_irq_mask(int cause) {
  static const unsigned causes[] = {
      FER_IRQ_ERROR_MASK,       FER_IRQ_CONTAIN_MASK,        FER_IRQ_FENCE_TIMEOUT_MASK,
      FER_IRQ_RESYNC_TIMEOUT_MASK, FER_IRQ_COMMIT_DONE_MASK, FER_IRQ_COMMIT_REFUSED_MASK,
      FER_IRQ_SWITCH_DONE_MASK, FER_IRQ_DEGRADE_MASK,        FER_IRQ_RECOVERY_MASK,
      FER_IRQ_SKEW_ERROR_MASK,  FER_IRQ_LINK_UP_MASK,        FER_IRQ_LANE_LOST_MASK,
      FER_IRQ_LANES_SHORT_MASK};
  if (cause < 0) {
    return (int)FER_IRQ_ALL_MASK;
  }
  return (cause < (int)(sizeof(causes) / sizeof(causes[0]))) ? (int)causes[cause] : 0;
}

/* LANE_STATUS fields: 0 NEVER_LOCKED, 1 LOST, 2 SHORT */
int fer_regs_lane_status_mask(int lanes, int field) {
  switch (field) {
    case 0:
      return (int)FER_LANE_STATUS_NEVER_LOCKED_MASK(lanes);
    case 1:
      return (int)FER_LANE_STATUS_LOST_MASK(lanes);
    case 2:
      return (int)FER_LANE_STATUS_SHORT_MASK;
    default:
      return 0;
  }
}

#ifdef __cplusplus
}
#endif
