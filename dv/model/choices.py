"""Readings the model takes where the interface specification leaves a choice open.

Each constant is used in exactly one place of the model or scoreboard, so a ruling on
the specification changes one line here.
"""

import os

from common import sim

# Reset value of a read-write register whose reset value the register tables omit
UNLISTED_RESET_VALUE = 0

# CONFIG bits 1:0: the PKA (bit 0) and the ChaCha20-Poly1305 lane (bit 1) are present where the
# top-level build sets PKA_EN and CHACHA_EN
_BUILD = sim.TOP_BUILDS[os.environ.get("ARR_TOP_BUILD", "top")]
CONFIG_ENGINE_BITS = (0b01 if _BUILD.get("PKA_EN", 1) else 0) | (0b10 if _BUILD.get("CHACHA_EN", 1) else 0)

# SA commands write no output, so their records carry out_len 0 and info 0
SA_COMMAND_OUT_LEN = 0

# info of a failed ESP job is not compared, because a failed job may or may not have a
# sequence number to report
CHECK_INFO_ON_FAILURE = False

# Whether an outbound job that ends in bus error has used up its sequence number is not
# stated, so after such a job the SA's numbers are checked only for being unique and
# increasing per ring, never for their exact value
BUS_ERROR_SEQUENCE_KNOWN = False

# Inbound ESN SAs authenticate SPI, inferred high word and low word (12 bytes), as
# RFC 4106 does and as outbound packets are built
INBOUND_AAD_ESN = True

# An inbound SA with the anti-replay flag clear never gets replay reject, and success
# still moves its window for ESN inference
ANTI_REPLAY_FLAG_GATES_CHECK = True

# A soft limit is reached when the count after the job is at least the limit, and a
# hard limit is passed when the count after the job is above the limit
SOFT_LIMIT_INCLUSIVE = True

# The SA interrupt message is SA_IRQ_DATA[31:16] with the SA index in bits 15:0,
# written as 4 bytes little-endian, once per SA between two sa_add commands
SA_IRQ_ONCE_PER_ADD = True

# An outbound job whose packet would not fit dst_len is refused before it takes a number
OVERSIZE_TAKES_SEQUENCE = False

# device_key[255:248] carries the first byte of the AES-256 device key (not stated in the
# specification; with the opposite order every sa_add fails its unwrap)
DEVICE_KEY_FIRST_BYTE_LOW = False

# A completion queue of 2^n entries holds at most 2^n - 1 unconsumed records, like a ring
CQ_USABLE_ENTRIES_LESS = 1
