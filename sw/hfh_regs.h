#ifndef HFH_REGS_H
#define HFH_REGS_H

/* CONTROL BLOCK */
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

#define HFH_ID_VALUE              0x48464831u
#define HFH_VERSION_VALUE         0x00010000u
#define HFH_TIME_INC_RESET        0x0002C71Cu

/* ARRAYS */
#define HFH_CHANNELS              64u
#define HFH_PROFILES              8u
#define HFH_LINES                 4u
#define HFH_LINE_A                0u
#define HFH_LINE_B                1u
#define HFH_LINE_R                2u
#define HFH_LINE_REC              3u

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
#define HFH_CHAN_EXPECT_LO(ch)    (0x3000u + 0x10u * (ch))
#define HFH_CHAN_EXPECT_HI(ch)    (0x3004u + 0x10u * (ch))
#define HFH_CHAN_STATE(ch)        (0x3008u + 0x10u * (ch))

/* CTRL AND STATUS */
#define HFH_CTRL_ENABLE           (1u << 0)
#define HFH_CTRL_SW_RESET         (1u << 1)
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

#endif
