"""Flux filter settings for the top-level tests: modelled lines, random settings and the register writes."""

import host as hostlib
from rqc_model import flux_bus
from rqc_model.filter import PMAX, SECTIONS, TAPS, coefficients_from_line

FILTER_DIRTY = hostlib.CAL_SHADOW + flux_bus.FILTER_DIRTY
FILTER_SETTLING = hostlib.CAL_SHADOW + flux_bus.FILTER_SETTLING
CHANNELS = 16
IDENTITY = 0x4000


def line_stages(rng, slowest=2000.0):
    """Two first-order distortions of a flux line: amplitudes of 1% to 5% and time constants of 20 ns to ``slowest``."""
    slow = (rng.choice((1, -1)) * rng.uniform(0.01, 0.05), rng.uniform(min(300.0, slowest), slowest))
    fast = (rng.choice((1, -1)) * rng.uniform(0.01, 0.05), rng.uniform(20.0, 200.0))
    return [slow, fast]


def set_filter(calibration, channel, taps, sections, enable=1):
    calibration.filter_enable[channel] = enable
    calibration.filter_taps[channel] = [tap & 0xFFFF for tap in taps]
    calibration.filter_sections[channel] = [(pole & 0xFFFFFF, gain & 0xFFFF) for pole, gain in sections]


def set_line(calibration, channel, stages, fir=None):
    """Enable the channel's filter with the coefficients that invert ``stages``."""
    taps, sections = coefficients_from_line(stages, fir)
    set_filter(calibration, channel, taps, sections)


def random_setting(rng):
    """(taps, sections) anywhere in the supported ranges, mostly near a real line's correction.

    Half the settings invert a modelled line with a short response on top.
    The others draw poles up to the limit, gains of either sign and taps
    around the identity, and some leave sections off. Large taps and gains
    saturate the output, which the specification defines.
    """
    kind = rng.random()
    if kind < 0.5:
        stages = line_stages(rng, rng.choice((500.0, 2000.0)))[: rng.randint(1, 2)]
        fir = None
        if rng.random() < 0.5:
            fir = [1.0, rng.uniform(-0.08, 0.08), rng.uniform(-0.04, 0.04), rng.uniform(-0.02, 0.02)]
        return coefficients_from_line(stages, fir)
    taps = [IDENTITY + rng.randint(-2000, 2000)] + [rng.randint(-1500, 1500) if rng.random() < 0.5 else 0
                                                     for _ in range(TAPS - 1)]
    if kind > 0.9:
        taps = [rng.randint(-32768, 32767) for _ in range(TAPS)]
    sections = []
    for _ in range(SECTIONS):
        if rng.random() < 0.3:
            sections.append((rng.randrange(1 << 24), 0))
            continue
        pole = rng.choice((rng.randrange(1 << 24), rng.randint(PMAX - 40000, (1 << 24) - 1),
                           rng.randint(0xF00000, 0xFFF000)))
        gain = rng.randint(-4000, 4000) if rng.random() < 0.8 else rng.randint(-32768, 32767)
        sections.append((pole, gain))
    return taps, sections


def filter_channels(calibration):
    return [channel for channel in range(CHANNELS) if calibration.filter_enable[channel]]


async def write_filters(host, calibration, channels=None):
    """Write every filter register of ``channels`` (default: those with the filter enabled) to the shadow copy."""
    if channels is None:
        channels = filter_channels(calibration)
    for channel in channels:
        words = calibration.filter_words(channel)
        for offset in sorted(words):
            await host.write64(hostlib.CAL_SHADOW + offset, words[offset])
    return sum(1 << channel for channel in channels)


async def load_filters(host, calibration):
    """Write the filters of the enabled channels after rst_n and check FILTER_DIRTY; the others stay reset."""
    written = await write_filters(host, calibration)
    dirty = await host.read64(FILTER_DIRTY)
    if dirty != written:
        raise AssertionError(f"FILTER_DIRTY reads 0x{dirty:x} after writing the filters of 0x{written:x}")


async def commit_filters(host, calibration):
    """Commit the enabled filters on top of a committed calibration; return the version.

    A commit loads a filter with the word in flight, which still holds the
    offset from before that commit, so filters committed together with a new
    offset start on a step and run a tail. Committing them in a second commit
    lets them start settled, as the model starts them at SYNC.
    """
    await load_filters(host, calibration)
    version = await host.commit()
    dirty = await host.read64(FILTER_DIRTY)
    if dirty:
        raise AssertionError(f"FILTER_DIRTY reads 0x{dirty:x} after the commit that took the filters")
    return version


def setup_version(calibration):
    """VERSION after bring-up: one commit, and one more for the filters if any is enabled."""
    return 2 if filter_channels(calibration) else 1
