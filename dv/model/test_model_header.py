# Payload codec against the RTL channel types

import random
import shutil
import subprocess
from pathlib import Path

from kls_model import encode, fields, width

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "model-py" / "header"
STRUCTS = ("core_req", "core_wdata", "core_rsp", "core_data", "snp_req", "snp_ack", "io_req",
           "io_wdata", "io_rsp", "axi_aw", "axi_w", "axi_b", "axi_ar", "axi_r", "event")
PACKAGES = {"small": "kls_llc_small_pkg", "full": "kls_llc_full_pkg"}


def _cases():
    generator = random.Random(7)
    cases = []
    for build, package in PACKAGES.items():
        for name in STRUCTS:
            values = {field: generator.getrandbits(bits) for field, bits in fields(name, build)}
            cases.append((build, package, name, values))
    return cases


def _source(cases):
    lines = ["module kls_layout_dump;", "  initial begin"]
    for index, (build, package, name, values) in enumerate(cases):
        total = width(name, build)
        variable = f"value_{index}"
        lines.insert(1, f"  {package}::{name}_t {variable};")
        lines.append(f"    {variable} = {total}'h{encode(name, values, build):x};")
        lines.append(f'    $display("%0d {build} {name} bits %0d", {index}, $bits({variable}));')
        for field, _ in fields(name, build):
            lines.append(f'    $display("%0d {build} {name} {field} %0h", {index}, '
                         f"{variable}.{field});")
    lines += ["    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines)


def test_layout_matches_channel_types():
    verilator = shutil.which("verilator")
    assert verilator, "verilator is needed to elaborate the channel types"
    cases = _cases()
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / "kls_layout_dump.sv"
    source.write_text(_source(cases))
    print("elaborating the channel types of both builds")
    command = [verilator, "--binary", "-Wno-fatal", "--top-module", "kls_layout_dump",
               "--Mdir", str(BUILD / "obj"), "-I" + str(ROOT / "rtl"),
               str(ROOT / "rtl" / "kls_pkg.sv"), str(ROOT / "rtl" / "top" / "kls_llc_small_pkg.sv"),
               str(ROOT / "rtl" / "top" / "kls_llc_full_pkg.sv"), str(source)]
    result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    assert result.returncode == 0, result.stderr[-4000:]
    run = subprocess.run([str(BUILD / "obj" / "Vkls_layout_dump")], capture_output=True,
                         text=True, timeout=120)
    assert run.returncode == 0, run.stderr[-2000:]
    seen = {}
    for line in run.stdout.splitlines():
        parts = line.split()
        if len(parts) == 5 and parts[3] == "bits":
            seen[(int(parts[0]), "bits")] = int(parts[4])
        elif len(parts) == 5:
            seen[(int(parts[0]), parts[3])] = int(parts[4], 16)
    checked = 0
    for index, (build, _, name, values) in enumerate(cases):
        assert seen.get((index, "bits")) == width(name, build), (build, name)
        for field, value in values.items():
            assert seen.get((index, field)) == value, (build, name, field)
            checked += 1
    print(f"{checked} fields of {len(cases)} structs match")
