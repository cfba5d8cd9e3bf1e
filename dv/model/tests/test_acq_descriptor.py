"""Descriptor layout against the formats page (each field's bit range typed from its table),
the encode/decode round trip, the memory-code overlay, and the checks of the acquisition unit
page one by one and in their order."""

import numpy as np
import pytest

from acg_model import acq, codes, params

# (field, beat, "hi:lo") as the formats page's table gives them.
TOP_FIELDS = [("tag", 0, "7:0"), ("prio", 0, "10:8"), ("band", 0, "12:12"),
              ("rate", 0, "17:16"), ("groups", 0, "19:18"), ("map_dump", 0, "20:20"),
              ("bypass", 0, "21:21"), ("handover", 0, "22:22"), ("start_mode", 0, "24:24"),
              ("map_shift", 0, "36:32"), ("ncoh", 0, "63:48"), ("ncnc", 0, "79:64"),
              ("phase_count", 0, "95:80"), ("thr", 0, "111:96"), ("qthr", 0, "127:112"),
              ("start_idx", 1, "47:0"), ("dopp_centre", 1, "95:64"), ("dopp_step", 1, "127:96"),
              ("code_rate", 2, "31:0"), ("rho_chip", 2, "45:32"), ("rho_frac", 2, "95:64")]
CODE_FIELDS = [("code_src", "0:0"), ("boc_en", "1:1"), ("templ", "3:2"), ("mcode_slot", "8:4"),
               ("code_len", "29:16"), ("lfsr_a_len", "35:32"), ("lfsr_a_taps", "49:36"),
               ("lfsr_a_init", "63:50"), ("lfsr_a_short", "77:64"), ("lfsr_b_len", "81:78"),
               ("lfsr_b_taps", "95:82"), ("lfsr_b_init", "109:96")]


def _range(text):
    hi, lo = (int(v) for v in text.split(":"))
    return lo, hi - lo + 1


def _defined_masks():
    masks = [0] * 8
    for _, beat, bits in TOP_FIELDS:
        lsb, width = _range(bits)
        masks[beat] |= ((1 << width) - 1) << lsb
    for _, bits in CODE_FIELDS:
        lsb, width = _range(bits)
        for g in range(4):
            masks[3 + g] |= ((1 << width) - 1) << lsb
    return masks


def _random_desc(rng, memory=False):
    values = {}
    for name, _, bits in TOP_FIELDS:
        values[name] = int(rng.integers(0, 1 << _range(bits)[1], dtype=np.uint64))
    codes = []
    for g in range(4):
        cv = {name: int(rng.integers(0, 1 << _range(bits)[1])) for name, bits in CODE_FIELDS}
        if memory and g % 2:
            cv["code_src"] = 1
            cv["mcode_addr"] = int(rng.integers(0, 1 << 40, dtype=np.uint64))
        else:
            cv["code_src"] = 0
        codes.append(acq.CodeDesc(**cv))
    return acq.Descriptor(**values, codes=codes)


def test_layout_by_hand():
    rng = np.random.default_rng(1)
    desc = _random_desc(rng)
    beats = [0] * 8
    for name, beat, bits in TOP_FIELDS:
        lsb, width = _range(bits)
        beats[beat] |= (getattr(desc, name) & ((1 << width) - 1)) << lsb
    for g in range(4):
        for name, bits in CODE_FIELDS:
            lsb, _ = _range(bits)
            beats[3 + g] |= getattr(desc.codes[g], name) << lsb
    data = acq.encode_descriptor(desc)
    assert len(data) == 128
    assert data == b"".join(b.to_bytes(16, "little") for b in beats)
    assert acq.descriptor_beats(desc) == beats
    # A few fields read back from bytes directly (little-endian fields in memory).
    assert data[0] == desc.tag
    assert int.from_bytes(data[6:8], "little") == desc.ncoh
    assert int.from_bytes(data[16:22], "little") == desc.start_idx
    assert int.from_bytes(data[40:44], "little") == desc.rho_frac


def test_round_trip():
    rng = np.random.default_rng(2)
    for _ in range(50):
        desc = _random_desc(rng)
        back = acq.decode_descriptor(acq.encode_descriptor(desc))
        # An LFSR description also reads its bits [103:64] as a memory-code address.
        for g in range(4):
            assert back.codes[g].mcode_addr == (acq.descriptor_beats(desc)[3 + g] >> 64) & (
                (1 << 40) - 1)
            back.codes[g].mcode_addr = 0
        assert back == desc
        assert acq.descriptor_beats(acq.decode_descriptor(acq.descriptor_beats(desc))) == \
            acq.descriptor_beats(desc)
        raw = rng.integers(0, 256, 128, dtype=np.uint8).tobytes()
        again = acq.encode_descriptor(acq.decode_descriptor(raw))
        # Random bytes come back with exactly their reserved bits cleared.
        want = [b & m for b, m in zip(acq.bytes_to_beats(raw), _defined_masks())]
        assert acq.bytes_to_beats(again) == want


def test_memory_code_overlay():
    rng = np.random.default_rng(3)
    desc = _random_desc(rng, memory=True)
    back = acq.decode_descriptor(acq.encode_descriptor(desc))
    for g in (1, 3):
        beat = acq.descriptor_beats(desc)[3 + g]
        assert (beat >> 64) & ((1 << 40) - 1) == desc.codes[g].mcode_addr
        assert back.codes[g].mcode_addr == desc.codes[g].mcode_addr
        assert back.codes[g].code_len == desc.codes[g].code_len
        # The overlaid LFSR fields read the address bits.
        assert back.codes[g].lfsr_a_short == desc.codes[g].mcode_addr & 0x3FFF


def test_signed_doppler_words():
    desc = acq.Descriptor(dopp_centre=-1, dopp_step=-(1 << 31))
    beat1 = acq.descriptor_beats(desc)[1]
    assert beat1 >> 64 == 0x8000_0000_FFFF_FFFF
    back = acq.decode_descriptor(acq.encode_descriptor(desc))
    assert (back.dopp_centre, back.dopp_step) == (0xFFFF_FFFF, 0x8000_0000)


def _valid(cfg_name="handset", groups=0):
    cfg = acq.acq_cfg(cfg_name)
    code = acq.CodeDesc.lfsr(codes.gps_ca_gen_cfg(1))
    desc = acq.Descriptor(groups=groups, ncoh=1, ncnc=1, phase_count=cfg.H(groups),
                          code_rate=1 << 30, codes=[code, code, code, code])
    assert acq.check_descriptor(desc, cfg) is None
    return desc, cfg


S = acq.AcqStatus


@pytest.mark.parametrize("change,status", [
    ({"rate": 3}, S.BAD_RATE),
    ({"groups": 3}, S.BAD_MODE),
    ({"bypass": 1, "handover": 1}, S.BAD_MODE),
    ({"band": 2}, S.BAD_BAND),
    ({"ncoh": 0}, S.BAD_COUNT),
    ({"ncnc": 0}, S.BAD_COUNT),
    ({"phase_count": 0}, S.BAD_RANGE),
    ({"phase_count": 2049}, S.BAD_RANGE),
    ({"code_rate": 0}, S.BAD_CODE),
    ({"code_rate": params.CODE_RATE_MAX + 1}, S.BAD_CODE),
    ({"rho_chip": 1023}, S.BAD_CODE),
])
def test_single_checks(change, status):
    desc, cfg = _valid()
    for k, v in change.items():
        setattr(desc, k, v)
    assert acq.check_descriptor(desc, cfg) == status


def test_limits_accepted():
    desc, cfg = _valid()
    desc.phase_count = 2048
    desc.code_rate = params.CODE_RATE_MAX
    desc.rho_chip = 1022
    desc.rate = 2
    desc.groups = 2
    desc.phase_count = cfg.H(2)
    assert acq.check_descriptor(desc, cfg) is None
    desc.phase_count = cfg.H(2) + 1
    assert acq.check_descriptor(desc, cfg) == S.BAD_RANGE


@pytest.mark.parametrize("field,value,ok", [
    ("code_len", 31, False), ("code_len", 32, True), ("code_len", 4096, True),
    ("code_len", 4097, False), ("lfsr_a_len", 1, False), ("lfsr_b_len", 15, False),
    ("lfsr_a_len", 14, True), ("lfsr_b_len", 2, True),
])
def test_code_checks(field, value, ok):
    desc, cfg = _valid(groups=2)   # K / G = 4,096
    setattr(desc.codes[3], field, value)
    assert acq.check_descriptor(desc, cfg) == (None if ok else S.BAD_CODE)


def test_unused_code_descriptions_not_checked():
    desc, cfg = _valid(groups=1)
    desc.codes[2] = acq.CodeDesc(code_len=0, lfsr_a_len=0)
    desc.codes[3] = acq.CodeDesc(code_src=1, code_len=5, mcode_addr=3)
    assert acq.check_descriptor(desc, cfg) is None
    desc.groups = 2
    desc.phase_count = 1
    assert acq.check_descriptor(desc, cfg) == S.BAD_CODE


def test_memory_code_checks():
    desc, cfg = _valid()
    desc.codes[0] = acq.CodeDesc.memory(0x1000_0000, 4092, lfsr_a_len=0, lfsr_b_len=0)
    assert acq.check_descriptor(desc, cfg) is None          # LFSR lengths not checked
    desc.codes[0].mcode_addr = 0x1000_0008
    assert acq.check_descriptor(desc, cfg) == S.BAD_CODE    # not 16-byte aligned
    desc.codes[0].mcode_addr = (1 << 40) - 512              # 4,092 chips = 512 bytes: fits
    assert acq.check_descriptor(desc, cfg) is None
    desc.codes[0].mcode_addr = (1 << 40) - 496
    assert acq.check_descriptor(desc, cfg) == S.BAD_CODE    # passes 2^40


def test_check_order():
    desc, cfg = _valid()
    desc.rate, desc.groups, desc.band, desc.ncoh, desc.phase_count = 3, 3, 1, 0, 0
    desc.code_rate = 0
    wearable = acq.acq_cfg("wearable")
    order = [s for s, _ in acq.descriptor_errors(desc, wearable)]
    assert order[0] == S.BAD_RATE and acq.check_descriptor(desc, wearable) == S.BAD_RATE
    desc.rate = 0
    assert acq.check_descriptor(desc, wearable) == S.BAD_MODE
    desc.groups = 0
    assert acq.check_descriptor(desc, wearable) == S.BAD_BAND
    desc.band = 0
    assert acq.check_descriptor(desc, wearable) == S.BAD_COUNT
    desc.ncoh = 1
    assert acq.check_descriptor(desc, wearable) == S.BAD_RANGE
    desc.phase_count = 1
    assert acq.check_descriptor(desc, wearable) == S.BAD_CODE
    desc.code_rate = 1
    assert acq.check_descriptor(desc, wearable) is None


def test_template_registers():
    tpl = acq.HoTemplate(epoch_periods=20, loop_closed=1, profile=5, tap_spacing=2, sec_len=100,
                         sec_code=(1 << 127) | 0xDEADBEEF)
    regs = tpl.regs()
    assert regs[0] == 20 | (1 << 8) | (5 << 9) | (2 << 12) | (100 << 14)
    assert regs[1:] == [0xDEADBEEF, 0, 0, 0x8000_0000]
    assert acq.HoTemplate.from_regs(regs) == tpl
    assert acq.default_templates()[0] == acq.HoTemplate(epoch_periods=0)
