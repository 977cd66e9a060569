"""Numeric definitions of include/arr_regs.h, parsed so that every test checks the header."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "include" / "arr_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+(ARR_\w+)\s+(.+?)\s*(?:/\*.*\*/)?\s*$")
_SHIFT = re.compile(r"^\(\s*1u\s*<<\s*(\d+)\s*\)$")
_NUMBER = re.compile(r"^(0x[0-9A-Fa-f]+|\d+)u?$")


def parse_header(path=HEADER):
    """Every numeric #define of the header, by name."""
    if not Path(path).is_file():
        raise FileNotFoundError(f"register header missing: {path}")
    values = {}
    for line in Path(path).read_text().splitlines():
        match = _DEFINE.match(line)
        if not match:
            continue
        name, text = match.groups()
        shift = _SHIFT.match(text)
        number = _NUMBER.match(text)
        if shift:
            values[name] = 1 << int(shift.group(1))
        elif number:
            values[name] = int(number.group(1), 0)
    if not values:
        raise ValueError(f"no register definitions parsed from {path}")
    return values


class HeaderNames:
    """Attribute access to header values, ARR_ prefix dropped; a missing name raises."""

    def __init__(self, values):
        self._values = values

    def __getattr__(self, name):
        full = "ARR_" + name
        if full not in self._values:
            raise AttributeError(f"{full} not defined in {HEADER.name}")
        return self._values[full]

    def __contains__(self, name):
        return ("ARR_" + name) in self._values


H = HeaderNames(parse_header())

# names the testbench relies on, checked at import so a renamed field fails at once
REQUIRED = [
    "REG_ID", "REG_CONFIG", "REG_CTRL", "REG_STATUS", "REG_SA_BASE_LO", "REG_SA_BASE_HI",
    "REG_KEY_CMD", "REG_KEY_STATUS", "REG_ERR_STATUS", "REG_ERR_INFO", "REG_ERR_ADDR_LO",
    "REG_ERR_ADDR_HI", "REG_ERR_IRQ_ADDR_LO", "REG_ERR_IRQ_ADDR_HI", "REG_ERR_IRQ_DATA",
    "REG_SA_IRQ_ADDR_LO", "REG_SA_IRQ_ADDR_HI", "REG_SA_IRQ_DATA", "REG_SCRATCH", "BLOCK_ID",
    "RING_REG_BASE", "RING_REG_STRIDE", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE",
    "RING_HEAD", "RING_TAIL", "RING_CQ_BASE_LO", "RING_CQ_BASE_HI", "RING_CQ_SIZE",
    "RING_CQ_HEAD", "RING_CQ_TAIL", "RING_CMD", "RING_STATUS", "RING_CFG", "RING_IRQ_ADDR_LO",
    "RING_IRQ_ADDR_HI", "RING_IRQ_DATA", "RING_IRQ_CFG", "RING_IRQ_TIMER", "RING_ERROR",
    "RING_CMD_START", "RING_CMD_STOP", "RING_CMD_RESET", "RING_STATUS_STARTED",
    "RING_STATUS_RESET_BUSY", "RING_STATUS_HALTED", "RING_STATUS_INFLIGHT_SHIFT",
    "RING_STATUS_INFLIGHT_MASK", "RING_CFG_WEIGHT_SHIFT", "RING_CFG_LIMIT_SHIFT",
    "RING_IRQ_CFG_COUNT_SHIFT", "RING_IRQ_CFG_ENABLE", "RING_ERROR_VALID",
    "RING_ERROR_INDEX_SHIFT", "CTRL_SOFT_RESET", "STATUS_SOFT_RESET_BUSY", "KEY_CMD_LOAD",
    "KEY_CMD_ZEROIZE", "KEY_STATUS_LOADED", "CONFIG_RINGS_SHIFT", "CONFIG_JOBS_SHIFT",
    "ERR_STATUS_VALID", "ERR_STATUS_CODE_SHIFT", "ERR_STATUS_CODE_MASK",
    "OP_ESP_OUT", "OP_ESP_IN", "OP_SA_ADD", "OP_SA_DELETE", "OP_SA_FLUSH", "OP_PK_RSA",
    "OP_PK_ECDSA", "OP_PK_ECDH", "OP_DRBG", "DESC_FLAG_IV_DRBG", "DESC_FLAG_FLUSH_ALL",
    "ST_SUCCESS", "ST_ICV_MISMATCH", "ST_BAD_PADDING", "ST_SEQ_EXHAUSTED",
    "ST_LIFETIME_EXPIRED", "ST_KEY_UNWRAP_FAIL", "ST_BUS_ERROR", "ST_MALFORMED",
    "ST_UNCORRECTABLE", "CQ_FLAG_PHASE", "CQ_FLAG_SOFT_LIFETIME", "SA_RECORD_BYTES",
    "SA_FLAG_VALID", "SA_FLAG_INBOUND", "SA_FLAG_TUNNEL", "SA_FLAG_ESN", "SA_FLAG_OUTER_IPV6",
    "SA_STATE_OPEN", "SA_STATE_POISONED", "CIPHER_AES_GCM", "CIPHER_CHACHA", "KEY_128", "KEY_192", "KEY_256",
    "BLOB_WRAPPED", "BLOB_SEALED",
]
for _name in REQUIRED:
    getattr(H, _name)
