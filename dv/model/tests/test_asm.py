import re
from pathlib import Path

import pytest

from rqc_model import asm
from rqc_model.asm import OpEntry

BELL_LISTING = """
    0x000  c8000001  QMASK   m0, 0x0001        ; q0
    0x001  c8200002  QMASK   m1, 0x0002        ; q1
    0x002  c0000000  QBUNDLE 1, wait 0
    0x003  01000000    H     m0
    0x004  c0000020  QBUNDLE 1, wait 32
    0x005  03000080    YM90  m1
    0x006  c0000020  QBUNDLE 1, wait 32
    0x007  04000000    CZ    m0
    0x008  c0000040  QBUNDLE 1, wait 64
    0x009  02000080    Y90   m1
    0x00a  c1000020  QBUNDLE 2, wait 32
    0x00b  10000000    MEAS  m0
    0x00c  10000080    MEAS  m1
    0x00d  a0200000  FMR     r1, q0
    0x00e  a0400001  FMR     r2, q1
    0x00f  44200000  SW      r1, 0(r0)
    0x010  44400004  SW      r2, 4(r0)
    0x011  fc000000  HALT
"""
BELL_OPCODES = {"H": 0x01, "Y90": 0x02, "YM90": 0x03, "CZ": 0x04, "MEAS": 0x10}
DEFS = Path(__file__).resolve().parents[3] / "rtl" / "rqc_defs.vh"


def defines():
    result = {}
    for line in DEFS.read_text().splitlines():
        match = re.match(r"`define\s+(RQC_\w+)\s+(\S+)", line)
        if match:
            result[match.group(1)] = match.group(2)
    return result


def test_bell_listing_matches_its_words():
    expected = [int(word, 16) for word in re.findall(r"0x[0-9a-f]{3}\s+([0-9a-f]{8})", BELL_LISTING)]
    assert asm.assemble(BELL_LISTING, BELL_OPCODES) == expected


def test_labels_and_conditions():
    words = asm.assemble(
        """
        LSET lc1, 3
    top: QBUNDLE 1, 8
        0x20 0x00f0 if q3
        LOOP lc1, top
        QBUNDLE 1, 0
        X m2 ifnot own
        BEQ r1, r0, top
        HALT
        """,
        {"X": 0x21},
    )
    assert words[1] == asm.qbundle(1, 8)
    assert words[2] == asm.operation(0x20, mask=0xF0, cond=True, polarity=1, qubit=3)
    assert words[3] == asm.loop(1, -2)
    assert words[5] == asm.operation(0x21, mask_register=2, cond=True, own=True, polarity=0)
    assert words[6] == asm.branch("BEQ", 1, 0, -5)


def test_operation_word_fields():
    word = asm.operation(0xAB, mask=0x8001, cond=True, own=True, polarity=1, qubit=5)
    assert word >> 24 == 0xAB
    assert word >> 23 & 1 == 1
    assert (word >> 7) & 0xFFFF == 0x8001
    assert word >> 6 & 1 and word >> 5 & 1 and word >> 4 & 1
    assert word & 0xF == 5
    assert asm.operation(1, mask_register=6) == (1 << 24) | (6 << 7)


def test_out_of_range_fields_are_refused():
    with pytest.raises(ValueError):
        asm.qbundle(5, 0)
    with pytest.raises(ValueError):
        asm.qbundle(1, 1 << 24)
    with pytest.raises(ValueError):
        OpEntry(xy_len=4096).encode()


def test_op_entry_layout_follows_the_shared_include():
    table = defines()
    for name, (low, width) in OpEntry.LAYOUT.items():
        key = "RQC_OP_" + name.upper()
        text = table[key]
        if ":" in text:
            high, low_text = text.split(":")
            assert (int(high), int(low_text)) == (low + width - 1, low), key
        else:
            assert (int(text), 1) == (low, width), key


def test_op_entry_round_trip():
    entry = OpEntry(
        xy_pulse_en=1,
        xy_phase_en=1,
        acq_en=1,
        xy_phase=0x8000,
        xy_start=2047,
        xy_len=2048,
        xy_amp=0xFFFF,
        xy_flat=4095,
        acq_len=4095,
        acq_wstart=1023,
        acq_delay=1023,
    )
    assert OpEntry.decode(entry.encode()) == entry
    assert len(entry.to_bytes()) == 32
    assert entry.to_bytes()[0] == 0b10011
