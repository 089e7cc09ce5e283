#include <stdio.h>

#include "cqf_regs.h"

static int failures, checked;

static void expect(const char *name, unsigned long header, unsigned long specified) {
  checked++;
  if (header == specified) return;
  failures++;
  printf("FAIL %s: header 0x%lx, specification 0x%lx\n", name, header, specified);
}

#define SAME(macro, value) expect(#macro, (unsigned long)(macro), (unsigned long)(value))

#define MISSING(macro) (checked++, failures++, printf("FAIL %s: not in the header\n", #macro))

/* OFFSETS */
static void offsets(void) {
  SAME(CQF_ID, 0x0000);
  SAME(CQF_CTRL, 0x0004);
  SAME(CQF_STATUS, 0x0008);
  SAME(CQF_IRQ_STATUS, 0x0010);
  SAME(CQF_IRQ_ENABLE, 0x0014);
  SAME(CQF_MAC_DA_LO, 0x0020);
  SAME(CQF_MAC_DA_HI, 0x0024);
  SAME(CQF_ETHERTYPE, 0x0028);
  SAME(CQF_VLAN_CTRL, 0x002C);
  for (unsigned n = 0; n < 4; n++) SAME(CQF_VLAN_VID(n), 0x0030 + 4 * n);
  SAME(CQF_EAXC_FIELDS, 0x0040);
  SAME(CQF_EPOCH_LO, 0x0050);
  SAME(CQF_EPOCH_HI, 0x0054);
  SAME(CQF_T2A_MIN_UP, 0x0060);
  SAME(CQF_T2A_MAX_UP, 0x0064);
  SAME(CQF_TCP_ADV_DL, 0x0068);
  SAME(CQF_T2A_MIN_CP_UL, 0x006C);
  SAME(CQF_T2A_MAX_CP_UL, 0x0070);
  SAME(CQF_TA3_MIN, 0x0074);
  SAME(CQF_TA3_MAX, 0x0078);
  SAME(CQF_WIN_CTRL, 0x007C);
  SAME(CQF_TIME_LO, 0x0080);
  SAME(CQF_TIME_HI, 0x0084);
  SAME(CQF_TIME_STEP_LO, 0x0088);
  SAME(CQF_TIME_STEP_HI, 0x008C);
  SAME(CQF_BUF_STATUS, 0x0090);
  SAME(CQF_UL_BUF_STATUS, 0x0094);
#ifdef CQF_DL_FLUSH
  SAME(CQF_DL_FLUSH, 0x0098);
#else
  MISSING(CQF_DL_FLUSH);
#endif
  SAME(CQF_MAC_SA_LO, 0x00A0);
  SAME(CQF_MAC_SA_HI, 0x00A4);
  SAME(CQF_UL_DA_LO, 0x00A8);
  SAME(CQF_UL_DA_HI, 0x00AC);
  SAME(CQF_UL_VLAN, 0x00B0);
  SAME(CQF_UL_MTU, 0x00B4);
  SAME(CQF_DM_START, 0x00C0);
  SAME(CQF_DM_RX_DELAY, 0x00C4);
  SAME(CQF_DM_RESP_COMP_LO, 0x00C8);
  SAME(CQF_DM_RESP_COMP_HI, 0x00CC);
  SAME(CQF_DM_REQ_COMP_LO, 0x00D0);
  SAME(CQF_DM_REQ_COMP_HI, 0x00D4);
  for (unsigned n = 0; n < 16; n++) {
    SAME(CQF_EAXC_DL(n), 0x0100 + 4 * n);
    SAME(CQF_EAXC_UL(n), 0x0140 + 4 * n);
  }
  for (unsigned s = 0; s < 64; s++) {
    SAME(CQF_STREAM_DL(s), 0x0400 + 4 * s);
    SAME(CQF_LATENCY_DL(s), 0x0500 + 4 * s);
    SAME(CQF_STREAM_UL(s), 0x0600 + 4 * s);
  }
  SAME(CQF_COUNTER(0), 0x2000);
  SAME(CQF_COUNTER(2047), 0x2000 + 4 * 2047);
  SAME(CQF_DM_RESULT(0), 0x4000);
  SAME(CQF_DM_RESULT(255), 0x4000 + 16 * 255);
  SAME(CQF_DM_RESULT_LAST, 0);
  SAME(CQF_DM_RESULT_MIN, 4);
  SAME(CQF_DM_RESULT_MAX, 8);
  SAME(CQF_DM_RESULT_COUNT, 12);
}

/* SIZES AND VALUES */
static void values(void) {
  SAME(CQF_ID_VALUE, 0x43514601);
  SAME(CQF_NUM_EAXC, 16);
  SAME(CQF_NUM_VID, 4);
  SAME(CQF_NUM_STREAM, 64);
  SAME(CQF_NUM_COUNTER, 2048);
  SAME(CQF_NUM_DM_ID, 256);
  SAME(CQF_ETHERTYPE_ECPRI, 0xAEFE);
  SAME(CQF_EAXC_FIELDS_RESET, 0x8440);
  SAME(CQF_UL_MTU_RESET, 1500);
  SAME(CQF_UL_MTU_MIN, 1500);
  SAME(CQF_UL_MTU_MAX, 9000);
  SAME(CQF_STREAM_NUM_PRB_MAX, 273);
}

/* FIELDS */
static void fields(void) {
  SAME(CQF_CTRL_PROMISC, 1u << 0);
  SAME(CQF_CTRL_BCAST, 1u << 1);
  SAME(CQF_STATUS_TIME_VALID, 1u << 0);
  SAME(CQF_STATUS_WIN_PENDING, 1u << 1);
  SAME(CQF_MAC_DA_HI_MASK, 0xFFFF);
  SAME(CQF_ETHERTYPE_MASK, 0xFFFF);
  SAME(CQF_VLAN_CTRL_UNTAGGED, 1u << 0);
  SAME(CQF_VLAN_CTRL_TAGGED, 1u << 1);
  SAME(CQF_VLAN_CTRL_VID_EN_SHIFT, 4);
  SAME(CQF_VLAN_CTRL_VID_EN_MASK, 0xF0);
  for (unsigned n = 0; n < 4; n++) SAME(CQF_VLAN_CTRL_VID_EN(n), 1u << (4 + n));
  SAME(CQF_VLAN_VID_MASK, 0xFFF);
  SAME(CQF_EAXC_FIELDS_DU_PORT_SHIFT, 0);
  SAME(CQF_EAXC_FIELDS_DU_PORT_MASK, 0x000F);
  SAME(CQF_EAXC_FIELDS_BAND_SHIFT, 4);
  SAME(CQF_EAXC_FIELDS_BAND_MASK, 0x00F0);
  SAME(CQF_EAXC_FIELDS_CC_SHIFT, 8);
  SAME(CQF_EAXC_FIELDS_CC_MASK, 0x0F00);
  SAME(CQF_EAXC_FIELDS_RU_PORT_SHIFT, 12);
  SAME(CQF_EAXC_FIELDS_RU_PORT_MASK, 0xF000);
  SAME(CQF_WIN_CTRL_COMMIT, 1u << 0);
  SAME(CQF_WIN_CTRL_PENDING, 1u << 1);
  SAME(CQF_WIN_CTRL_REFUSED, 1u << 2);
  SAME(CQF_BUF_USED_SHIFT, 0);
  SAME(CQF_BUF_USED_MASK, 0x1FFF);
  SAME(CQF_BUF_PEAK_SHIFT, 16);
  SAME(CQF_BUF_PEAK_MASK, 0x1FFF0000);
  SAME(CQF_MAC_SA_HI_MASK, 0xFFFF);
  SAME(CQF_UL_DA_HI_MASK, 0xFFFF);
  SAME(CQF_UL_VLAN_VID_SHIFT, 0);
  SAME(CQF_UL_VLAN_VID_MASK, 0xFFF);
  SAME(CQF_UL_VLAN_PCP_SHIFT, 13);
  SAME(CQF_UL_VLAN_PCP_MASK, 0xE000);
  SAME(CQF_UL_VLAN_EN, 1u << 16);
  SAME(CQF_UL_MTU_MASK, 0x3FFF);
  SAME(CQF_DM_START_ID_MASK, 0xFF);
  SAME(CQF_DM_START_TWO_STEP, 1u << 8);
  SAME(CQF_EAXC_ID_SHIFT, 0);
  SAME(CQF_EAXC_ID_MASK, 0xFFFF);
  SAME(CQF_EAXC_EN, 1u << 16);
  SAME(CQF_EAXC_MU_MASK_SHIFT, 17);
  SAME(CQF_EAXC_MU_MASK_MASK, 0x000E0000);
  for (unsigned mu = 0; mu < 3; mu++) SAME(CQF_EAXC_MU(mu), 1u << (17 + mu));
  SAME(CQF_EAXC_DEF_MU_SHIFT, 20);
  SAME(CQF_EAXC_DEF_MU_MASK, 0x00300000);
  SAME(CQF_EAXC_UP_COMP, 1u << 22);
  SAME(CQF_EAXC_STATIC_COMP_SHIFT, 24);
  SAME(CQF_EAXC_STATIC_COMP_MASK, 0xFF000000);
  SAME(CQF_STREAM(5, 2), 5 << 2 | 2);
  SAME(CQF_STREAM(15, 3), 63);
  SAME(CQF_STREAM_NUM_PRB_SHIFT, 0);
  SAME(CQF_STREAM_NUM_PRB_MASK, 0x1FF);
  SAME(CQF_STREAM_EN, 1u << 31);
  SAME(CQF_LATENCY_MASK, 0xFFFFF);
#ifdef CQF_DL_FLUSH_BUSY
  SAME(CQF_DL_FLUSH_BUSY, 1u << 0);
#else
  MISSING(CQF_DL_FLUSH_BUSY);
#endif
}

/* INTERRUPTS */
static void interrupts(void) {
  static const char *const names[] = {"IRQ_TIME_STEP",   "IRQ_EXHAUST",     "IRQ_OVERFLOW", "IRQ_REL_MISS",
                                      "IRQ_WIN_REFUSED", "IRQ_WIN_SWITCH", "IRQ_ABORT"};
  const unsigned long header[] = {CQF_IRQ_TIME_STEP,   CQF_IRQ_EXHAUST,    CQF_IRQ_OVERFLOW, CQF_IRQ_REL_MISS,
                                  CQF_IRQ_WIN_REFUSED, CQF_IRQ_WIN_SWITCH, CQF_IRQ_ABORT};
  for (unsigned bit = 0; bit < sizeof(header) / sizeof(header[0]); bit++) expect(names[bit], header[bit], 1ul << bit);
#ifdef CQF_IRQ_FLUSH_DONE
  SAME(CQF_IRQ_FLUSH_DONE, 1u << 7);
#else
  MISSING(CQF_IRQ_FLUSH_DONE);
#endif
#ifdef CQF_IRQ_UL_CMD_DROP
  SAME(CQF_IRQ_UL_CMD_DROP, 1u << 8);
#else
  MISSING(CQF_IRQ_UL_CMD_DROP);
#endif
  SAME(CQF_IRQ_ALL, 0x1FF);
}

/* COUNTERS */
static void counters(void) {
  static const char *const names[] = {
      "FILTER_DA",  "FILTER_VLAN",  "FILTER_ETYPE", "ECPRI_HDR",   "ECPRI_TYPE",  "UNKNOWN_EAXC", "ABORT",
      "OVERFLOW",   "LENGTH",       "DELAY_DROP",   NULL,          "DL_EXHAUST",  "DL_DESC",      "CTX_BUSY",
      "CTX_SEALED", "ROW_FULL",     "ROW_OVERLAP",  "ROW_STALE",   "UP_NOMATCH",  "UP_RANGE",     "REL_LATE",
      "REL_MISSED", "TIME_STEP",    "UP_DIR",       "UL_SECTION",  "UP_DUP_PRB",  "SEQ_SUBSEQ",   "UL_CAP_DROP",
      "UL_CAP_ORDER", "UL_EXHAUST", "TX_LOST",      "TX_TS_UNKNOWN", "DM_RX",     "DM_TX",        "DM_UNMATCHED",
      "UL_CMD_DROP"};
  const unsigned long header[] = {
      CQF_CG_FILTER_DA,   CQF_CG_FILTER_VLAN,  CQF_CG_FILTER_ETYPE, CQF_CG_ECPRI_HDR,    CQF_CG_ECPRI_TYPE,
      CQF_CG_UNKNOWN_EAXC, CQF_CG_ABORT,       CQF_CG_OVERFLOW,     CQF_CG_LENGTH,       CQF_CG_DELAY_DROP,
      10,                 CQF_CG_DL_EXHAUST,   CQF_CG_DL_DESC,      CQF_CG_CTX_BUSY,     CQF_CG_CTX_SEALED,
      CQF_CG_ROW_FULL,    CQF_CG_ROW_OVERLAP,  CQF_CG_ROW_STALE,    CQF_CG_UP_NOMATCH,   CQF_CG_UP_RANGE,
      CQF_CG_REL_LATE,    CQF_CG_REL_MISSED,   CQF_CG_TIME_STEP,    CQF_CG_UP_DIR,       CQF_CG_UL_SECTION,
      CQF_CG_UP_DUP_PRB,  CQF_CG_SEQ_SUBSEQ,   CQF_CG_UL_CAP_DROP,  CQF_CG_UL_CAP_ORDER, CQF_CG_UL_EXHAUST,
      CQF_CG_TX_LOST,     CQF_CG_TX_TS_UNKNOWN, CQF_CG_DM_RX,       CQF_CG_DM_TX,        CQF_CG_DM_UNMATCHED,
      CQF_CG_UL_CMD_DROP};
  for (unsigned id = 0; id < sizeof(header) / sizeof(header[0]); id++)
    if (names[id]) expect(names[id], header[id], id);

  SAME(CQF_PLANE_DLC, 0);
  SAME(CQF_PLANE_DLU, 1);
  SAME(CQF_PLANE_ULC, 2);
  SAME(CQF_PLANE_GLOBAL, 3);
  SAME(CQF_CK_ONTIME, 0);
  SAME(CQF_CK_EARLY, 1);
  SAME(CQF_CK_LATE, 2);
  SAME(CQF_CK_CORRUPT, 3);
  SAME(CQF_CK_DUPLICATE, 4);
  SAME(CQF_CK_MISSING, 5);
  SAME(CQF_CK_REORDER, 6);
  SAME(CQF_CK_EXTENSION, 7);
  SAME(CQF_CK_UL_SENT, 4);
  SAME(CQF_CK_UL_LATE, 5);
  SAME(CQF_CNT_INDEX(2, 0x2B, 5), 2 << 9 | 0x2B << 3 | 5);
  SAME(CQF_CNT_SEQ_INDEX(1, 7, 6), 1 << 9 | (7 << 2 | 3) << 3 | 6);
  SAME(CQF_CNT_GLOBAL(34), 0x600 + 34);
  SAME(CQF_COUNTER(CQF_CNT_GLOBAL(0)), 0x2000 + 4 * 0x600);
}

int main(void) {
  offsets();
  values();
  fields();
  interrupts();
  counters();
  printf("register header: %d of %d values match the specification\n", checked - failures, checked);
  return failures != 0;
}
