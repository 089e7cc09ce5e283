#ifndef CQF_REGS_H
#define CQF_REGS_H

/* Register offsets */
#define CQF_ID                0x0000u
#define CQF_CTRL              0x0004u
#define CQF_STATUS            0x0008u
#define CQF_IRQ_STATUS        0x0010u
#define CQF_IRQ_ENABLE        0x0014u
#define CQF_MAC_DA_LO         0x0020u
#define CQF_MAC_DA_HI         0x0024u
#define CQF_ETHERTYPE         0x0028u
#define CQF_VLAN_CTRL         0x002Cu
#define CQF_VLAN_VID(n)       (0x0030u + 4u * (n))
#define CQF_EAXC_FIELDS       0x0040u
#define CQF_EPOCH_LO          0x0050u
#define CQF_EPOCH_HI          0x0054u
#define CQF_T2A_MIN_UP        0x0060u
#define CQF_T2A_MAX_UP        0x0064u
#define CQF_TCP_ADV_DL        0x0068u
#define CQF_T2A_MIN_CP_UL     0x006Cu
#define CQF_T2A_MAX_CP_UL     0x0070u
#define CQF_TA3_MIN           0x0074u
#define CQF_TA3_MAX           0x0078u
#define CQF_WIN_CTRL          0x007Cu
#define CQF_TIME_LO           0x0080u
#define CQF_TIME_HI           0x0084u
#define CQF_TIME_STEP_LO      0x0088u
#define CQF_TIME_STEP_HI      0x008Cu
#define CQF_BUF_STATUS        0x0090u
#define CQF_UL_BUF_STATUS     0x0094u
#define CQF_DL_FLUSH          0x0098u
#define CQF_MAC_SA_LO         0x00A0u
#define CQF_MAC_SA_HI         0x00A4u
#define CQF_UL_DA_LO          0x00A8u
#define CQF_UL_DA_HI          0x00ACu
#define CQF_UL_VLAN           0x00B0u
#define CQF_UL_MTU            0x00B4u
#define CQF_DM_START          0x00C0u
#define CQF_DM_RX_DELAY       0x00C4u
#define CQF_DM_RESP_COMP_LO   0x00C8u
#define CQF_DM_RESP_COMP_HI   0x00CCu
#define CQF_DM_REQ_COMP_LO    0x00D0u
#define CQF_DM_REQ_COMP_HI    0x00D4u
#define CQF_EAXC_DL(n)        (0x0100u + 4u * (n))
#define CQF_EAXC_UL(n)        (0x0140u + 4u * (n))
#define CQF_STREAM_DL(s)      (0x0400u + 4u * (s))
#define CQF_LATENCY_DL(s)     (0x0500u + 4u * (s))
#define CQF_STREAM_UL(s)      (0x0600u + 4u * (s))
#define CQF_COUNTER(i)        (0x2000u + 4u * (i))
#define CQF_DM_RESULT(i)      (0x4000u + 16u * (i))

#define CQF_ID_VALUE          0x43514601u
#define CQF_NUM_EAXC          16u
#define CQF_NUM_VID           4u
#define CQF_NUM_STREAM        64u
#define CQF_NUM_COUNTER       2048u
#define CQF_NUM_DM_ID         256u

/* CTRL */
#define CQF_CTRL_PROMISC      (1u << 0)
#define CQF_CTRL_BCAST        (1u << 1)

/* STATUS */
#define CQF_STATUS_TIME_VALID (1u << 0)
#define CQF_STATUS_WIN_PENDING (1u << 1)

/* IRQ_STATUS and IRQ_ENABLE */
#define CQF_IRQ_TIME_STEP     (1u << 0)
#define CQF_IRQ_EXHAUST       (1u << 1)
#define CQF_IRQ_OVERFLOW      (1u << 2)
#define CQF_IRQ_REL_MISS      (1u << 3)
#define CQF_IRQ_WIN_REFUSED   (1u << 4)
#define CQF_IRQ_WIN_SWITCH    (1u << 5)
#define CQF_IRQ_ABORT         (1u << 6)
#define CQF_IRQ_FLUSH_DONE    (1u << 7)
#define CQF_IRQ_UL_CMD_DROP   (1u << 8)
#define CQF_IRQ_ALL           0x1FFu

/* MAC_DA_HI, ETHERTYPE */
#define CQF_MAC_DA_HI_MASK    0x0000FFFFu
#define CQF_ETHERTYPE_MASK    0x0000FFFFu
#define CQF_ETHERTYPE_ECPRI   0xAEFEu

/* VLAN_CTRL and VLAN_VIDn */
#define CQF_VLAN_CTRL_UNTAGGED     (1u << 0)
#define CQF_VLAN_CTRL_TAGGED       (1u << 1)
#define CQF_VLAN_CTRL_VID_EN_SHIFT 4u
#define CQF_VLAN_CTRL_VID_EN_MASK  (0xFu << 4)
#define CQF_VLAN_CTRL_VID_EN(n)    (1u << (4u + (n)))
#define CQF_VLAN_VID_MASK          0x00000FFFu

/* EAXC_FIELDS, widths from the top of the eAxC ID */
#define CQF_EAXC_FIELDS_DU_PORT_SHIFT  0u
#define CQF_EAXC_FIELDS_DU_PORT_MASK   (0xFu << 0)
#define CQF_EAXC_FIELDS_BAND_SHIFT     4u
#define CQF_EAXC_FIELDS_BAND_MASK      (0xFu << 4)
#define CQF_EAXC_FIELDS_CC_SHIFT       8u
#define CQF_EAXC_FIELDS_CC_MASK        (0xFu << 8)
#define CQF_EAXC_FIELDS_RU_PORT_SHIFT  12u
#define CQF_EAXC_FIELDS_RU_PORT_MASK   (0xFu << 12)
#define CQF_EAXC_FIELDS_RESET          0x8440u

/* WIN_CTRL */
#define CQF_WIN_CTRL_COMMIT   (1u << 0)
#define CQF_WIN_CTRL_PENDING  (1u << 1)
#define CQF_WIN_CTRL_REFUSED  (1u << 2)

/* BUF_STATUS and UL_BUF_STATUS */
#define CQF_BUF_USED_SHIFT    0u
#define CQF_BUF_USED_MASK     (0x1FFFu << 0)
#define CQF_BUF_PEAK_SHIFT    16u
#define CQF_BUF_PEAK_MASK     (0x1FFFu << 16)

/* DL_FLUSH */
#define CQF_DL_FLUSH_BUSY     (1u << 0)

/* MAC_SA_HI, UL_DA_HI: address bits [47:32] */
#define CQF_MAC_SA_HI_MASK    0x0000FFFFu
#define CQF_UL_DA_HI_MASK     0x0000FFFFu

/* UL_VLAN, the egress tag {PCP, 0, VID} */
#define CQF_UL_VLAN_VID_SHIFT 0u
#define CQF_UL_VLAN_VID_MASK  (0xFFFu << 0)
#define CQF_UL_VLAN_PCP_SHIFT 13u
#define CQF_UL_VLAN_PCP_MASK  (0x7u << 13)
#define CQF_UL_VLAN_EN        (1u << 16)

/* UL_MTU: bytes of eCPRI header and payload per packet */
#define CQF_UL_MTU_MASK       0x00003FFFu
#define CQF_UL_MTU_RESET      1500u
#define CQF_UL_MTU_MIN        1500u
#define CQF_UL_MTU_MAX        9000u

/* DM_START: a write starts a measurement, reads return 0 */
#define CQF_DM_START_ID_MASK  0x000000FFu
#define CQF_DM_START_TWO_STEP (1u << 8)

/* DM_RESULT[i] words, delays in signed ns; a write to COUNT clears the id */
#define CQF_DM_RESULT_LAST    0x0u
#define CQF_DM_RESULT_MIN     0x4u
#define CQF_DM_RESULT_MAX     0x8u
#define CQF_DM_RESULT_COUNT   0xCu

/* EAXC_DL[n] and EAXC_UL[n] */
#define CQF_EAXC_ID_SHIFT     0u
#define CQF_EAXC_ID_MASK      (0xFFFFu << 0)
#define CQF_EAXC_EN           (1u << 16)
#define CQF_EAXC_MU_MASK_SHIFT 17u
#define CQF_EAXC_MU_MASK_MASK (0x7u << 17)
#define CQF_EAXC_MU(mu)       (1u << (17u + (mu)))
#define CQF_EAXC_DEF_MU_SHIFT 20u
#define CQF_EAXC_DEF_MU_MASK  (0x3u << 20)
#define CQF_EAXC_UP_COMP      (1u << 22)
#define CQF_EAXC_STATIC_COMP_SHIFT 24u
#define CQF_EAXC_STATIC_COMP_MASK  (0xFFu << 24)

/* STREAM_DL[s], STREAM_UL[s] and LATENCY_DL[s], s = {entry, mu} */
#define CQF_STREAM(entry, mu) ((((entry) & 0xFu) << 2) | ((mu) & 0x3u))
#define CQF_STREAM_NUM_PRB_SHIFT 0u
#define CQF_STREAM_NUM_PRB_MASK  (0x1FFu << 0)
#define CQF_STREAM_NUM_PRB_MAX   273u
#define CQF_STREAM_EN            (1u << 31)
#define CQF_LATENCY_MASK         0x000FFFFFu

/* Counter index {plane, stream, kind} */
#define CQF_PLANE_DLC         0u
#define CQF_PLANE_DLU         1u
#define CQF_PLANE_ULC         2u
#define CQF_PLANE_GLOBAL      3u

#define CQF_CK_ONTIME         0u
#define CQF_CK_EARLY          1u
#define CQF_CK_LATE           2u
#define CQF_CK_CORRUPT        3u
#define CQF_CK_DUPLICATE      4u
#define CQF_CK_MISSING        5u
#define CQF_CK_REORDER        6u
#define CQF_CK_EXTENSION      7u
/* plane 2 at uplink streams with mu below 3 */
#define CQF_CK_UL_SENT        4u
#define CQF_CK_UL_LATE        5u

#define CQF_CNT_INDEX(plane, stream, kind) \
  ((((plane) & 0x3u) << 9) | (((stream) & 0x3Fu) << 3) | ((kind) & 0x7u))
/* SEQ_ID counters (DUPLICATE, MISSING, REORDER) sit at mu code 3 of the entry */
#define CQF_CNT_SEQ_INDEX(plane, entry, kind) \
  CQF_CNT_INDEX((plane), CQF_STREAM((entry), 3u), (kind))
#define CQF_CNT_GLOBAL(id)    (0x600u | ((id) & 0x1FFu))

#define CQF_CG_FILTER_DA      0u
#define CQF_CG_FILTER_VLAN    1u
#define CQF_CG_FILTER_ETYPE   2u
#define CQF_CG_ECPRI_HDR      3u
#define CQF_CG_ECPRI_TYPE     4u
#define CQF_CG_UNKNOWN_EAXC   5u
#define CQF_CG_ABORT          6u
#define CQF_CG_OVERFLOW       7u
#define CQF_CG_LENGTH         8u
#define CQF_CG_DELAY_DROP     9u
#define CQF_CG_DL_EXHAUST     11u
#define CQF_CG_DL_DESC        12u
#define CQF_CG_CTX_BUSY       13u
#define CQF_CG_CTX_SEALED     14u
#define CQF_CG_ROW_FULL       15u
#define CQF_CG_ROW_OVERLAP    16u
#define CQF_CG_ROW_STALE      17u
#define CQF_CG_UP_NOMATCH     18u
#define CQF_CG_UP_RANGE       19u
#define CQF_CG_REL_LATE       20u
#define CQF_CG_REL_MISSED     21u
#define CQF_CG_TIME_STEP      22u
#define CQF_CG_UP_DIR         23u
#define CQF_CG_UL_SECTION     24u
#define CQF_CG_UP_DUP_PRB     25u
#define CQF_CG_SEQ_SUBSEQ     26u
#define CQF_CG_UL_CAP_DROP    27u
#define CQF_CG_UL_CAP_ORDER   28u
#define CQF_CG_UL_EXHAUST     29u
#define CQF_CG_TX_LOST        30u
#define CQF_CG_TX_TS_UNKNOWN  31u
#define CQF_CG_DM_RX          32u
#define CQF_CG_DM_TX          33u
#define CQF_CG_DM_UNMATCHED   34u
#define CQF_CG_UL_CMD_DROP    35u

#endif
