import binascii

LINES = ("a", "b", "r", "rec")
LINE_R = 2
LINE_REC = 3
LANES = 6

MAX_FRAME = (1518, 1518, 1536, 1518)
FEC_HEADER_BYTES = 16

RX_COUNTERS = ("FRAMES", "FCS_BAD", "NOT_UDP", "IP_CSUM", "FRAGMENT", "NO_CHANNEL",
               "MALFORMED", "FEC_HDR", "PARITY", "ACCEPTED", "FEC_MISMATCH", "TRUNCATED",
               "OVERSIZE", "DISABLED")
BLOCK_COUNTERS = ("DIRECT", "DUPLICATE", "OLD_SESSION", "SESSION", "CANCEL", "GAP",
                  "HOLD_DROP", "MSG_OVERFLOW", "MSG_MALFORMED", "HEARTBEAT", "EOS",
                  "CHAN_RESET_DROP", "MESSAGES")
FX_COUNTERS = ("SLOT_SHORTAGE", "BLOCKS_COMPLETE", "BLOCKS_FAST", "BLOCKS_SLOW",
               "DECODE_FAIL", "CRC_FAIL", "REBUILT", "HOLD_OVERFLOW", "RANGES_RELEASED",
               "REQUESTS", "RETRIES", "REPLIES", "REPLIES_LATE", "REPLIES_UNMATCHED")

# REGISTER MAP
ID = 0x0000
VERSION = 0x0004
CTRL = 0x0008
STATUS = 0x000C
CHAN_RESET = 0x0010
TIME_INC = 0x0014
TIME_LO = 0x0018
TIME_HI = 0x001C
IRQ_STATUS = 0x0020
IRQ_ENABLE = 0x0024
COUNTER_CLEAR = 0x0028
LATER_FIRST = 0x0030
LATER_LAST = 0x007C

# SETTINGS OF THE HOLD, GAP, FEC AND REQUEST UNITS
SETTINGS = {
    "SKEW_WINDOW": (0x0030, 0xFFFF, 0x00000100),
    "FEC_WAIT": (0x0034, 0xFFFFFF, 0x00004E20),
    "GAP_TIMEOUT": (0x0038, 0xFFFFFF, 0x00030000),
    "RETRY_LIMIT": (0x003C, 0xF, 0x00000003),
    "REQ_RETRY": (0x0040, 0xFFFFFF, 0x00004000),
    "REQ_RATE": (0x0044, 0xFFFF, 0x00000040),
    "FEC_B": (0x0048, 0xFF, 0),
    "FEC_SETTLE": (0x004C, 0xFFFF, 0x00000400),
    "BLOCK_TIMEOUT": (0x0050, 0xFFFFFF, 0x00010000),
    "STALE_TIMEOUT": (0x0054, 0xFFFFFFFF, 0),
    "HOLD_TIMEOUT": (0x0060, 0xFFFFFF, 0x00030000),
    "REQ_SRC_MAC_LO": (0x0068, 0xFFFFFFFF, 0),
    "REQ_SRC_MAC_HI": (0x006C, 0xFFFF, 0),
    "REQ_DST_MAC_LO": (0x0070, 0xFFFFFFFF, 0),
    "REQ_DST_MAC_HI": (0x0074, 0xFFFF, 0),
    "REQ_SRC_ADDR": (0x0078, 0xFFFFFFFF, 0),
    "REQ_SRC_PORT": (0x007C, 0xFFFF, 0),
}
CHAN_STALE_LO = 0x0058
CHAN_STALE_HI = 0x005C
HOLD_FREE = 0x0064
HOLD_WORDS = 8192
HOLD_WORD_BYTES = 32

CTRL_ENABLE = 1 << 0
CTRL_SW_RESET = 1 << 1
CTRL_REC_UNSOLICITED = 1 << 2
CHAN_RESET_GO = 1 << 31

IRQ_DP_RESET_DONE = 1 << 0
IRQ_CHAN_RESET_DONE = 1 << 1
IRQ_HOLD_DROP = 1 << 2
IRQ_MSG_OVERFLOW = 1 << 3
IRQ_PARSE_ERROR = 1 << 4
IRQ_CANCEL = 1 << 5
IRQ_STALE = 1 << 6
IRQ_DECODE_FAIL = 1 << 7
IRQ_SLOT_SHORTAGE = 1 << 8

PROFILE_FIELDS = ("PROF_SESSION", "PROF_SEQ", "PROF_COUNT", "PROF_MSG", "PROF_EOS")
RESET_TIME_INC = 0x0002C71C


def chan_cfg(ch):
    return 0x0100 + 4 * ch


def profile_reg(slot, field):
    return 0x0400 + 0x20 * slot + 4 * PROFILE_FIELDS.index(field)


def table_addr(line, entry):
    return 0x1000 + 0x400 * line + 8 * entry


def table_port(line, entry):
    return 0x1004 + 0x400 * line + 8 * entry


def rx_counter(line, name):
    return 0x2000 + 0x40 * line + 4 * RX_COUNTERS.index(name)


def block_counter(name):
    return 0x2100 + 4 * BLOCK_COUNTERS.index(name)


def fx_counter(name):
    return 0x2180 + 4 * FX_COUNTERS.index(name)


def req_server_addr(slot):
    return 0x0080 + 8 * slot


def req_server_port(slot):
    return 0x0084 + 8 * slot


def chan_expect_lo(ch):
    return 0x3000 + 0x10 * ch


def chan_expect_hi(ch):
    return 0x3004 + 0x10 * ch


def chan_state(ch):
    return 0x3008 + 0x10 * ch


# TUSER FIELDS
def tuser_fields(tuser):
    return {
        "channel": tuser & 0x3F,
        "seq": (tuser >> 6) & (2**64 - 1),
        "timestamp": (tuser >> 70) & (2**64 - 1),
        "recovered": (tuser >> 134) & 1,
        "gap": (tuser >> 135) & 1,
        "cancel": (tuser >> 136) & 1,
        "session": (tuser >> 137) & 1,
    }


def make_tuser(channel, seq, timestamp, recovered=0, gap=0, cancel=0, session=0):
    return (channel | (seq & (2**64 - 1)) << 6 | (timestamp & (2**64 - 1)) << 70
            | recovered << 134 | gap << 135 | cancel << 136 | session << 137)


def fec_crc(header):
    return binascii.crc_hqx(bytes(header[:14]), 0xFFFF)
