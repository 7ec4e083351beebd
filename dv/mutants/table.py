"""Mutant table and unit map"""

import glob
from dataclasses import dataclass, fields
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
DEFAULT_TABLE = Path(__file__).resolve().parent / "mutants.tsv"

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status",
           "waiver"]
KINDS = ("control", "data")
STATUSES = ("", "killed", "survived", "no-build", "line-gone", "timeout", "error")
MAX_WAIVERS = 2

# Units and their source files, in draw order
UNITS = {
    "ingress": ["rtl/kls_ingress.sv", "rtl/kls_ingress_account.sv", "rtl/kls_wdrr.sv"],
    "tag_pipe": ["rtl/kls_tag_pipe.sv", "rtl/kls_tag_arrays.sv", "rtl/kls_tag_hazard.sv",
                 "rtl/kls_dir_decide.sv", "rtl/kls_tag_decide.sv"],
    "partition": ["rtl/kls_partition.sv"],
    "tracker": ["rtl/kls_tracker.sv", "rtl/kls_tracker_order.sv", "rtl/kls_tracker_wb.sv",
                "rtl/kls_tracker_send.sv", "rtl/kls_core.sv"],
    "data_array": ["rtl/kls_data_array.sv"],
    "line_buf": ["rtl/kls_line_buf.sv"],
    "mem_port": ["rtl/kls_mem_port.sv", "rtl/kls_wb_buffer.sv"],
    "directory": ["rtl/kls_directory.sv"],
    "pool": ["rtl/kls_pool.sv", "rtl/kls_pool_credit.sv", "rtl/kls_pool_port.sv"],
    "rsp_out": ["rtl/kls_rsp_out.sv"],
    "stash": ["rtl/kls_stash.sv", "rtl/kls_io_rsp.sv", "rtl/kls_io_wdata.sv"],
    "delete": ["rtl/kls_delete.sv"],
    "maint": ["rtl/kls_maint.sv", "rtl/kls_suspect.sv"],
    "regs": ["rtl/kls_regs.sv", "rtl/kls_regs_events.sv", "rtl/kls_regs_slice.sv"],
    "wb_bound": ["rtl/kls_wb_bound.sv"],
    "err_queue": ["rtl/kls_err_queue.sv"],
    "lib": ["rtl/lib/*.sv"],
}


class TableError(Exception):
    pass


@dataclass
class Row:
    id: str
    unit: str
    file: str
    line: int
    kind: str
    operator: str
    old: str
    new: str
    test: str = ""
    status: str = ""
    waiver: str = ""

    def cells(self):
        return [str(getattr(self, column.name)) for column in fields(self)]


def unit_files(unit, root=ROOT):
    """Expand a unit's file patterns, relative to the source tree."""
    files = []
    for pattern in UNITS[unit]:
        matches = sorted(glob.glob(str(root / pattern)))
        if not matches:
            raise TableError(f"unit {unit}: no file matches {pattern}")
        files += [str(Path(match).relative_to(root)) for match in matches]
    return files


def read_table(path):
    """Return the table's comment lines and rows, refusing any malformed line."""
    if not path.is_file():
        raise TableError(f"{path} does not exist")
    comments = []
    rows = []
    header_seen = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip():
            continue
        if text.startswith("#"):
            comments.append(text)
            continue
        cells = text.split("\t")
        if not header_seen:
            if cells != COLUMNS:
                raise TableError(f"{path}:{number}: header must be {' '.join(COLUMNS)}")
            header_seen = True
            continue
        if len(cells) != len(COLUMNS):
            raise TableError(f"{path}:{number}: expected {len(COLUMNS)} columns, found "
                             f"{len(cells)}")
        row = Row(*cells)
        if not row.line.isdigit():
            raise TableError(f"{path}:{number}: line '{row.line}' is not a number")
        row.line = int(row.line)
        if row.unit not in UNITS:
            raise TableError(f"{path}:{number}: unknown unit '{row.unit}'")
        if row.kind not in KINDS:
            raise TableError(f"{path}:{number}: kind must be control or data")
        if row.status not in STATUSES:
            raise TableError(f"{path}:{number}: unknown status '{row.status}'")
        if not row.old or not row.new or row.old == row.new:
            raise TableError(f"{path}:{number}: old and new text must differ")
        if any(row.id == other.id for other in rows):
            raise TableError(f"{path}:{number}: id {row.id} is listed twice")
        rows.append(row)
    if not header_seen:
        raise TableError(f"{path}: no header line")
    waivers = [row.id for row in rows if row.waiver]
    if len(waivers) > MAX_WAIVERS:
        raise TableError(f"{path}: {len(waivers)} waivers ({', '.join(waivers)}), at most "
                         f"{MAX_WAIVERS} are allowed")
    return comments, rows


def format_row(row):
    cells = row.cells()
    for cell in cells:
        if "\t" in cell or "\n" in cell:
            raise TableError(f"row {row.id}: a cell holds a tab or a line break")
    return "\t".join(cells)
