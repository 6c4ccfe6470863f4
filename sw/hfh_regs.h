#ifndef HFH_REGS_H
#define HFH_REGS_H

/* REGISTERS */
#define HFH_ID                    0x0000u
#define HFH_VERSION               0x0004u
#define HFH_CTRL                  0x0008u
#define HFH_STATUS                0x000Cu
#define HFH_CHAN_RESET            0x0010u
#define HFH_TIME_INC              0x0014u
#define HFH_TIME_LO               0x0018u
#define HFH_TIME_HI               0x001Cu
#define HFH_IRQ_STATUS            0x0020u
#define HFH_IRQ_ENABLE            0x0024u
#define HFH_COUNTER_CLEAR         0x0028u
#define HFH_SKEW_WINDOW           0x0030u
#define HFH_FEC_WAIT              0x0034u
#define HFH_GAP_TIMEOUT           0x0038u
#define HFH_RETRY_LIMIT           0x003Cu
#define HFH_REQ_RETRY             0x0040u
#define HFH_REQ_RATE              0x0044u
#define HFH_FEC_B                 0x0048u
#define HFH_FEC_SETTLE            0x004Cu
#define HFH_BLOCK_TIMEOUT         0x0050u
#define HFH_STALE_TIMEOUT         0x0054u
#define HFH_CHAN_STALE_LO         0x0058u
#define HFH_CHAN_STALE_HI         0x005Cu
#define HFH_HOLD_TIMEOUT          0x0060u
#define HFH_HOLD_FREE             0x0064u
#define HFH_REQ_SRC_MAC_LO        0x0068u
#define HFH_REQ_SRC_MAC_HI        0x006Cu
#define HFH_REQ_DST_MAC_LO        0x0070u
#define HFH_REQ_DST_MAC_HI        0x0074u
#define HFH_REQ_SRC_ADDR          0x0078u
#define HFH_REQ_SRC_PORT          0x007Cu

/* REGISTER ARRAYS */
#define HFH_REQ_SERVER_ADDR(p)    (0x0080u + 0x8u * (p))
#define HFH_REQ_SERVER_PORT(p)    (0x0084u + 0x8u * (p))
#define HFH_CHAN_CFG(ch)          (0x0100u + 0x4u * (ch))
#define HFH_PROF_SESSION(p)       (0x0400u + 0x20u * (p))
#define HFH_PROF_SEQ(p)           (0x0404u + 0x20u * (p))
#define HFH_PROF_COUNT(p)         (0x0408u + 0x20u * (p))
#define HFH_PROF_MSG(p)           (0x040Cu + 0x20u * (p))
#define HFH_PROF_EOS(p)           (0x0410u + 0x20u * (p))
#define HFH_TBL_ADDR(line, e)     (0x1000u + 0x400u * (line) + 0x8u * (e))
#define HFH_TBL_PORT(line, e)     (0x1004u + 0x400u * (line) + 0x8u * (e))
#define HFH_LINE_COUNTER(line, i) (0x2000u + 0x40u * (line) + 0x4u * (i))
#define HFH_BLOCK_COUNTER(i)      (0x2100u + 0x4u * (i))
#define HFH_FX_COUNTER(i)         (0x2180u + 0x4u * (i))
#define HFH_CHAN_EXPECT_LO(ch)    (0x3000u + 0x10u * (ch))
#define HFH_CHAN_EXPECT_HI(ch)    (0x3004u + 0x10u * (ch))
#define HFH_CHAN_STATE(ch)        (0x3008u + 0x10u * (ch))

/* RESET VALUES */
#define HFH_ID_VALUE              0x48464831u
#define HFH_VERSION_VALUE         0x00010000u
#define HFH_TIME_INC_RESET        0x0002C71Cu
#define HFH_SKEW_WINDOW_RESET     0x00000100u
#define HFH_FEC_WAIT_RESET        0x00004E20u
#define HFH_GAP_TIMEOUT_RESET     0x00030000u
#define HFH_RETRY_LIMIT_RESET     0x00000003u
#define HFH_REQ_RETRY_RESET       0x00004000u
#define HFH_REQ_RATE_RESET        0x00000040u
#define HFH_FEC_SETTLE_RESET      0x00000400u
#define HFH_BLOCK_TIMEOUT_RESET   0x00010000u
#define HFH_HOLD_TIMEOUT_RESET    0x00030000u
#define HFH_HOLD_FREE_RESET       0x00002000u

/* SIZES */
#define HFH_CHANNELS              64u
#define HFH_PROFILES              8u
#define HFH_LINES                 4u
#define HFH_LINE_A                0u
#define HFH_LINE_B                1u
#define HFH_LINE_R                2u
#define HFH_LINE_REC              3u

/* CTRL AND STATUS */
#define HFH_CTRL_ENABLE           (1u << 0)
#define HFH_CTRL_SW_RESET         (1u << 1)
#define HFH_CTRL_REC_UNSOLICITED  (1u << 2)
#define HFH_STATUS_DP_BUSY        (1u << 0)
#define HFH_STATUS_CHAN_BUSY      (1u << 1)

/* CHAN_RESET */
#define HFH_CHAN_RESET_CH_SHIFT   0
#define HFH_CHAN_RESET_CH_MASK    0x0000003Fu
#define HFH_CHAN_RESET_GO         (1u << 31)
#define HFH_CHAN_RESET_BUSY       (1u << 31)

/* IRQ_STATUS AND IRQ_ENABLE */
#define HFH_IRQ_DP_RESET_DONE     (1u << 0)
#define HFH_IRQ_CHAN_RESET_DONE   (1u << 1)
#define HFH_IRQ_HOLD_DROP         (1u << 2)
#define HFH_IRQ_MSG_OVERFLOW      (1u << 3)
#define HFH_IRQ_PARSE_ERROR       (1u << 4)
#define HFH_IRQ_CANCEL            (1u << 5)
#define HFH_IRQ_STALE             (1u << 6)
#define HFH_IRQ_DECODE_FAIL       (1u << 7)
#define HFH_IRQ_SLOT_SHORTAGE     (1u << 8)
#define HFH_IRQ_ALL               0x000001FFu

/* CHAN_CFG */
#define HFH_CHAN_CFG_PROF_SHIFT   0
#define HFH_CHAN_CFG_PROF_MASK    0x00000007u
#define HFH_CHAN_CFG_FEC_EN       (1u << 8)

/* PROFILE REGISTERS */
#define HFH_PROF_OFF_SHIFT        0
#define HFH_PROF_OFF_MASK         0x000000FFu
#define HFH_PROF_WIDTH_SHIFT      8
#define HFH_PROF_WIDTH4_MASK      0x00000F00u  /* PROF_SESSION and PROF_SEQ */
#define HFH_PROF_WIDTH2_MASK      0x00000300u  /* PROF_COUNT and PROF_MSG */
#define HFH_PROF_LE               (1u << 16)
#define HFH_PROF_LEN_INCL         (1u << 17)
#define HFH_PROF_EOS_VAL_SHIFT    0
#define HFH_PROF_EOS_VAL_MASK     0x0000FFFFu
#define HFH_PROF_EOS_EN           (1u << 16)

#define HFH_PROF_SESSION_RESET    0x00000A00u
#define HFH_PROF_SEQ_RESET        0x0000080Au
#define HFH_PROF_COUNT_RESET      0x00000212u
#define HFH_PROF_MSG_RESET        0x00000214u
#define HFH_PROF_EOS_RESET        0x0001FFFFu

/* TBL_PORT */
#define HFH_TBL_PORT_SHIFT        0
#define HFH_TBL_PORT_MASK         0x0000FFFFu
#define HFH_TBL_VALID             (1u << 31)

/* CHAN_STATE */
#define HFH_CHAN_STATE_VALID      (1u << 0)
#define HFH_CHAN_STATE_RESETTING  (1u << 1)
#define HFH_CHAN_STATE_PENDING    (1u << 2)
#define HFH_CHAN_STATE_LANES_SHIFT 3
#define HFH_CHAN_STATE_LANES_MASK 0x00000038u

/* RECEIVER COUNTER INDEXES */
#define HFH_CNT_FRAMES            0u
#define HFH_CNT_FCS_BAD           1u
#define HFH_CNT_NOT_UDP           2u
#define HFH_CNT_IP_CSUM           3u
#define HFH_CNT_FRAGMENT          4u
#define HFH_CNT_NO_CHANNEL        5u
#define HFH_CNT_MALFORMED         6u
#define HFH_CNT_FEC_HDR           7u
#define HFH_CNT_PARITY            8u
#define HFH_CNT_ACCEPTED          9u
#define HFH_CNT_FEC_MISMATCH      10u
#define HFH_CNT_TRUNCATED         11u
#define HFH_CNT_OVERSIZE          12u
#define HFH_CNT_DISABLED          13u
#define HFH_LINE_COUNTERS         14u

/* BLOCK COUNTER INDEXES */
#define HFH_CNT_DIRECT            0u
#define HFH_CNT_DUPLICATE         1u
#define HFH_CNT_OLD_SESSION       2u
#define HFH_CNT_SESSION           3u
#define HFH_CNT_CANCEL            4u
#define HFH_CNT_GAP               5u
#define HFH_CNT_HOLD_DROP         6u
#define HFH_CNT_MSG_OVERFLOW      7u
#define HFH_CNT_MSG_MALFORMED     8u
#define HFH_CNT_HEARTBEAT         9u
#define HFH_CNT_EOS               10u
#define HFH_CNT_CHAN_RESET_DROP   11u
#define HFH_CNT_MESSAGES          12u
#define HFH_BLOCK_COUNTERS        13u

/* FEC, HOLD, GAP AND REQUEST COUNTER INDEXES */
#define HFH_CNT_SLOT_SHORTAGE     0u
#define HFH_CNT_BLOCKS_COMPLETE   1u
#define HFH_CNT_BLOCKS_FAST       2u
#define HFH_CNT_BLOCKS_SLOW       3u
#define HFH_CNT_DECODE_FAIL       4u
#define HFH_CNT_CRC_FAIL          5u
#define HFH_CNT_REBUILT           6u
#define HFH_CNT_HOLD_OVERFLOW     7u
#define HFH_CNT_RANGES_RELEASED   8u
#define HFH_CNT_REQUESTS          9u
#define HFH_CNT_RETRIES           10u
#define HFH_CNT_REPLIES           11u
#define HFH_CNT_REPLIES_LATE      12u
#define HFH_CNT_REPLIES_UNMATCHED 13u
#define HFH_FX_COUNTERS           14u

/* SETTING FIELDS */
#define HFH_SKEW_WINDOW_MASK      0x0000FFFFu
#define HFH_FEC_WAIT_MASK         0x00FFFFFFu
#define HFH_GAP_TIMEOUT_MASK      0x00FFFFFFu
#define HFH_RETRY_LIMIT_MASK      0x0000000Fu
#define HFH_REQ_RETRY_MASK        0x00FFFFFFu
#define HFH_REQ_RATE_MASK         0x0000FFFFu
#define HFH_FEC_B_MASK            0x000000FFu
#define HFH_FEC_SETTLE_MASK       0x0000FFFFu
#define HFH_BLOCK_TIMEOUT_MASK    0x00FFFFFFu
#define HFH_HOLD_TIMEOUT_MASK     0x00FFFFFFu
#define HFH_HOLD_FREE_MASK        0x00003FFFu
#define HFH_MAC_HI_MASK           0x0000FFFFu
#define HFH_UDP_PORT_MASK         0x0000FFFFu

#endif
