"""Generate the register map's derived files from rtl/regs/acg_regs.rdl (`make regs`).

systemrdl-compiler elaborates the description once per shipped configuration; the PeakRDL
exporters write the C header (sw/include/acg_regs.h), the register reference
(doc/registers_reference.md) and IP-XACT (rtl/regs/ipxact/); this script writes the C encodings
(sw/include/acg_regs_enums.h) and the testbench's register map (dv/ral/acg_regs_map.py) from the
compiler's node tree. The header, the reference and the encodings are of the main (handset)
configuration: the other configurations have the same offsets and fewer instances, counted in
CFG0..CFG2.

    gen_regs.py [--out DIR]    write every file under DIR (default: the repository root)
"""

from __future__ import annotations

import argparse
import pathlib
import tempfile

from peakrdl_cheader.exporter import CHeaderExporter
from peakrdl_ipxact import IPXACTExporter
from peakrdl_markdown.exporter import MarkdownExporter
from systemrdl import RDLCompiler
from systemrdl.node import FieldNode, RegNode
from systemrdl.rdltypes import OnWriteType

ROOT = pathlib.Path(__file__).resolve().parents[2]
RDL = "rtl/regs/acg_regs.rdl"
NOTE = f"Generated from {RDL} by rtl/regs/gen_regs.py (make regs); do not edit."

# Parameters of the description per shipped configuration (acg_pkg's AcgCfgHandset and
# AcgCfgWearable).
CONFIGS = {
    "handset": dict(NUM_PORTS=4, PORT_SAMPLE_BITS=4, NUM_BANDS=2, SBUF_WORDS_LOG2=13,
                    SBUF_COMP_BITS=5, NUM_CHANNELS=128, NUM_FINGERS=8, NUM_LANES=2,
                    LANE_SAMPLES=8, NUM_PROFILES=8, MCODE_SLOTS=16, GC_SECTIONS=16,
                    GC_TAPS_LOG2=7, DOPPLER_BINS=8, GC_CODES_MAX=4),
    "wearable": dict(NUM_PORTS=1, PORT_SAMPLE_BITS=2, NUM_BANDS=1, SBUF_WORDS_LOG2=11,
                     SBUF_COMP_BITS=3, NUM_CHANNELS=8, NUM_FINGERS=4, NUM_LANES=1,
                     LANE_SAMPLES=4, NUM_PROFILES=4, MCODE_SLOTS=4, GC_SECTIONS=2,
                     GC_TAPS_LOG2=6, DOPPLER_BINS=4, GC_CODES_MAX=2),
}
MAIN = "handset"


def elaborate(rdl: pathlib.Path, cfg: str):
    rdlc = RDLCompiler()
    rdlc.compile_file(str(rdl))
    return rdlc.elaborate("acg_regs", parameters=CONFIGS[cfg]).top


def field_row(f: FieldNode) -> tuple:
    """(name, lsb, width, sw, w1c, reset, walk_zero, encoding, hw) of a field."""
    sw = ("r" if f.is_sw_readable else "") + ("w" if f.is_sw_writable else "")
    hw = ("r" if f.is_hw_readable else "") + ("w" if f.is_hw_writable else "")
    w1c = f.get_property("onwrite") == OnWriteType.woclr
    enc = f.get_property("encode")
    return (f.inst_name, f.lsb, f.width, sw, w1c, f.get_property("reset"),
            bool(f.get_property("acg_walk_zero", default=False)),
            enc.type_name if enc is not None else None, hw or "na")


def reg_rows(top) -> list[tuple]:
    """(path, address, command, volatile, fields) of every register, arrays unrolled, by
    address."""
    rows = []
    for node in top.descendants(unroll=True):
        if not isinstance(node, RegNode):
            continue
        path = node.get_path(hier_separator=".", array_suffix="[{index:d}]")
        path = path.split(".", 1)[1]
        rows.append((path, node.absolute_address,
                     bool(node.get_property("acg_command", default=False)),
                     bool(node.get_property("acg_volatile", default=False)),
                     tuple(field_row(f) for f in node.fields())))
    return sorted(rows, key=lambda r: r[1])


def enums(top) -> dict[str, dict[str, int]]:
    """Every encoding the description uses, by type name."""
    out = {}
    for node in top.descendants():
        if isinstance(node, FieldNode):
            enc = node.get_property("encode")
            if enc is not None and enc.type_name not in out:
                out[enc.type_name] = {m.name: m.value for m in enc}
    return dict(sorted(out.items()))


def write_python(path: pathlib.Path, tops: dict) -> None:
    lines = [f'"""Register map of {RDL}, every configuration. {NOTE}', "",
             "REGS[cfg]: (path, address, command, volatile, fields) per register, by address; a",
             "field is",
             "(name, lsb, width, sw access r/w/rw, write one to clear, reset or None, walk writes",
             "zero, encoding or None, hw access r/w/rw/na). ENUMS: encodings by type name.",
             'PARAMS: the description\'s parameters per configuration."""', "",
             f"PARAMS = {CONFIGS!r}", "",
             f"ENUMS = {enums(tops[MAIN])!r}", "", "REGS = {"]
    for cfg, top in tops.items():
        lines.append(f"    {cfg!r}: [")
        lines += [f"        {row!r}," for row in reg_rows(top)]
        lines.append("    ],")
    lines.append("}")
    path.write_text("\n".join(lines) + "\n")


def c_name(name: str) -> str:
    out = ""
    for i, ch in enumerate(name):
        if ch.isupper() and i and (name[i - 1].islower() or name[i - 1].isdigit()):
            out += "_"
        out += ch.upper()
    return out


def enum_users(top) -> dict[str, list[str]]:
    """The fields (register path.field, arrays at index 0) of each encoding."""
    out: dict[str, list[str]] = {}
    for node in top.descendants(unroll=True):
        if isinstance(node, FieldNode) and node.get_property("encode") is not None:
            path = node.get_path(hier_separator=".", array_suffix="[{index:d}]").split(".", 1)[1]
            if "[" in path and not all(part.endswith("[0]") for part in path.split(".")
                                       if "[" in part):
                continue
            out.setdefault(node.get_property("encode").type_name, []).append(path)
    return out


def markdown_encodings(top) -> str:
    """The encodings section of the register reference: every code of every encoding."""
    users = enum_users(top)
    types = {}
    for field in top.descendants():
        if isinstance(field, FieldNode) and field.get_property("encode") is not None:
            enc = field.get_property("encode")
            types.setdefault(enc.type_name, enc)
    lines = ["", "## Field encodings", ""]
    for type_name, enc in sorted(types.items()):
        lines += [f"### {type_name}", "", "Fields: " + ", ".join(users.get(type_name, [])), "",
                  "|Value|Name|Meaning|", "|-----|----|-------|"]
        lines += [f"|{m.value}|{m.name}|{m.rdl_desc or ''}|" for m in enc]
        lines.append("")
    return "\n".join(lines)


def write_c_enums(path: pathlib.Path, top) -> None:
    lines = [f"// Acadia-GNSS register field encodings. {NOTE}", "",
             "#ifndef ACG_REGS_ENUMS_H", "#define ACG_REGS_ENUMS_H", ""]
    for type_name, members in enums(top).items():
        lines.append(f"enum {type_name} {{")
        lines += [f"  ACG_{c_name(m)} = {v}," for m, v in members.items()]
        lines += ["};", ""]
    lines.append("#endif  // ACG_REGS_ENUMS_H")
    path.write_text("\n".join(lines) + "\n")


def prepend(path: pathlib.Path, text: str, after_first_line: bool = False) -> None:
    body = path.read_text()
    if after_first_line:
        first, rest = body.split("\n", 1)
        path.write_text(f"{first}\n{text}\n{rest}")
    else:
        path.write_text(f"{text}\n{body}")


def main() -> None:
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--out", type=pathlib.Path, default=ROOT)
    out = ap.parse_args().out
    tops = {cfg: elaborate(ROOT / RDL, cfg) for cfg in CONFIGS}
    files = {"header": out / "sw/include/acg_regs.h",
             "enums": out / "sw/include/acg_regs_enums.h",
             "reference": out / "doc/registers_reference.md",
             "python": out / "dv/ral/acg_regs_map.py"}
    for path in files.values():
        path.parent.mkdir(parents=True, exist_ok=True)
    CHeaderExporter().export(tops[MAIN], str(files["header"]))
    prepend(files["header"], f"// {NOTE}")
    write_c_enums(files["enums"], tops[MAIN])
    with tempfile.TemporaryDirectory() as tmp:
        # The exporter writes the input file list as given: name the description by its path
        # in the repository.
        md = pathlib.Path(tmp) / "ref.md"
        MarkdownExporter().export(tops[MAIN], str(md), input_files=[RDL])
        files["reference"].write_text(f"<!-- {NOTE} -->\n\n{md.read_text()}"
                                      f"{markdown_encodings(tops[MAIN])}")
    for cfg, top in tops.items():
        xml = out / f"rtl/regs/ipxact/acg_regs_{cfg}.xml"
        xml.parent.mkdir(parents=True, exist_ok=True)
        IPXACTExporter(vendor="acadia-gnss", library="acg", version="1.0").export(
            top, str(xml), component_name=f"acg_regs_{cfg}")
        prepend(xml, f"<!-- {NOTE} -->", after_first_line=True)
    write_python(files["python"], tops)


if __name__ == "__main__":
    main()
