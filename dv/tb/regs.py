# ============================================================================
# regs.py : register map read from the C header
# ============================================================================

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def load_header(path):
    pattern = re.compile(r"#define\s+AGL_IOCB_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u")
    values = {name: int(text, 0) for name, text in pattern.findall(path.read_text())}
    if "ID_OFFSET" not in values or "SCRATCH_OFFSET" not in values:
        raise RuntimeError(f"register header {path} gave no offsets")
    return values


HDR = load_header(ROOT / "sw" / "agl_iocb_regs.h")
