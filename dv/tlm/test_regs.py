import os
import re

import pytest

import spec

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw",
                      "hfh_regs.h")


def defines():
    values = {}
    with open(HEADER) as handle:
        for line in handle:
            match = re.match(r"#define\s+(HFH_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", line)
            if match:
                values[match.group(1)] = int(match.group(2), 0)
    return values


@pytest.fixture(scope="module")
def header():
    if not os.path.exists(HEADER):
        pytest.fail("register header sw/hfh_regs.h is missing")
    return defines()


def test_control_registers(header):
    for name in ("ID", "VERSION", "CTRL", "STATUS", "CHAN_RESET", "TIME_INC", "TIME_LO",
                 "TIME_HI", "IRQ_STATUS", "IRQ_ENABLE", "COUNTER_CLEAR"):
        assert header["HFH_" + name] == getattr(spec, name), name


def test_counter_indexes(header):
    for i, name in enumerate(spec.RX_COUNTERS):
        assert header["HFH_CNT_" + name] == i, name
    for i, name in enumerate(spec.BLOCK_COUNTERS):
        assert header["HFH_CNT_" + name] == i, name


def test_array_bases():
    assert spec.chan_cfg(3) == 0x010C
    assert spec.profile_reg(2, "PROF_EOS") == 0x0450
    assert spec.table_port(3, 63) == 0x1C00 + 0x1F8 + 4
    assert spec.rx_counter(2, "PARITY") == 0x2080 + 8 * 4
    assert spec.block_counter("MESSAGES") == 0x2130
    assert spec.chan_state(63) == 0x33F8
