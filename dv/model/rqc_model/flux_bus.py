"""The end of a flux channel: the predistortion filter, its settings, loading and offset timing."""

from collections import deque

from . import dsp

CHANNELS = 16
TAPS = 8
SECTIONS = 4
IDENTITY_TAP = 0x4000
# The word x of DAC cycle C takes the offset active in C - 1 through a disabled
# filter and in C - 5 through an enabled one.
DISABLED_OFFSET_DELAY = 1
ENABLED_OFFSET_DELAY = 5
# Cycles in which the bank derives a section's coefficients after a SECTION write
SECTION_DERIVE = 11
# FILTER_SETTLING, the commit wait and the lane clock see the settled state of the cycle before
SETTLING_LAG = 1

# Calibration window offsets
FILTER_BASE = 0x200
FILTER_STRIDE = 0x40
TAPS_LO = 0x08
TAPS_HI = 0x10
SECTION = 0x18
FILTER_DIRTY = 0x600
FILTER_SETTLING = 0x608


def filter_offset(channel):
    return FILTER_BASE + FILTER_STRIDE * channel


def tap_word(taps):
    return sum((tap & 0xFFFF) << (16 * index) for index, tap in enumerate(taps))


def section_word(pole, gain):
    return (pole & 0xFFFFFF) | (gain & 0xFFFF) << 32


def setting_words(enable, taps, sections):
    """{offset from the channel's FILTER register: 64-bit value} of one channel's filter registers."""
    words = {0: enable & 1, TAPS_LO: tap_word(taps[:4]), TAPS_HI: tap_word(taps[4:])}
    for index, (pole, gain) in enumerate(sections):
        words[SECTION + 8 * index] = section_word(pole, gain)
    return words


def make_filter(taps, sections, x):
    from .filter import FluxFilter

    flux_filter = FluxFilter(list(taps), [tuple(section) for section in sections])
    flux_filter.load(x)
    return flux_filter


class FluxOutput:
    """What one channel puts on the flux bus, cycle by cycle, from its word x.

    Settings and offsets take effect as the commit makes them active (``S + 2``),
    and the bus follows from the next cycle. ``step`` is called once a cycle,
    after ``offset`` has given the offset for the cycle's word x.
    """

    def __init__(self, offset, setting):
        self.offsets = deque([offset] * ENABLED_OFFSET_DELAY, maxlen=ENABLED_OFFSET_DELAY)
        self.active_offset = offset
        self.active = setting
        self.setting = setting
        self.load_next = False
        self.load_pending = False
        self.filter = None
        if setting[0]:
            self.filter = make_filter(setting[1], setting[2], self._settled_input(offset))

    @staticmethod
    def _settled_input(offset):
        return dsp.saturate(dsp.signed(offset, 16), dsp.DAC_W)[0]

    @property
    def enabled(self):
        return bool(self.setting[0])

    def offset(self):
        """Offset in the word x of this cycle."""
        delay = ENABLED_OFFSET_DELAY if self.enabled else DISABLED_OFFSET_DELAY
        return self.offsets[-delay]

    def commit(self, offset, setting, dirty):
        """Registers of a commit, active from this cycle on."""
        self.active_offset = offset
        if dirty:
            self.active = setting
            self.load_next = bool(setting[0])

    def core_reset(self):
        """Held w is zero, so the filter takes the offset and leaves the reset settled."""
        if self.filter is not None:
            self.filter.load(self._settled_input(self.offset()))

    def step(self, samples, word):
        """(bus word, clamped) of this cycle from its four samples x."""
        clamped = False
        if self.setting[0]:
            if self.load_pending or self.filter is None:
                self.filter = make_filter(self.setting[1], self.setting[2], samples[0])
            self.load_pending = False
            outputs, clamped = self.filter.step(list(samples))
            word = dsp.pack_real_word(outputs)
        else:
            self.filter = None
        self.offsets.append(self.active_offset)
        self.setting = self.active
        self.load_pending, self.load_next = self.load_next, False
        return word, bool(clamped)

    @property
    def settled(self):
        return self.filter is None or bool(self.filter.settled)
