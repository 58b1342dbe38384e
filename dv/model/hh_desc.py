import dataclasses

import numpy as np

from hh_params import P

# FIELDS AS (LSB, WIDTH)
DESC_FIELDS = {
    "opcode": (P["D_OPCODE_LSB"], P["D_OPCODE_W"]),
    "dtype": (P["D_DTYPE_LSB"], P["DTYPE_W"]),
    "smode": (P["D_SMODE_LSB"], P["SMODE_W"]),
    "hd": (P["D_HD_LSB"], P["HD_W"]),
    "ps": (P["D_PS_LSB"], P["PS_W"]),
    "fence": (P["D_FENCE_BIT"], 1),
    "bfmt": (P["D_BFMT_LSB"], P["D_BFMT_W"]),
    "rsvd0": (P["D_RSVD0_LSB"], P["D_RSVD0_W"]),
    "group": (P["D_GROUP_LSB"], P["GROUP_W"]),
    "tokens": (P["D_TOKENS_LSB"], P["TOKENS_W"]),
    "kvheads": (P["D_KVHEADS_LSB"], P["D_KVHEADS_W"]),
    "rsvd0b": (P["D_RSVD0B_BIT"], 1),
    "length": (P["D_LEN_LSB"], P["POS_W"]),
    "rope_mode": (P["D_ROPE_MODE_LSB"], P["D_ROPE_MODE_W"]),
    "rope_dim": (P["D_ROPE_DIM_LSB"], P["D_ROPE_DIM_W"]),
    "rsvd1": (P["D_RSVD1_LSB"], P["D_RSVD1_W"]),
    "qpos": (P["D_QPOS_LSB"], P["POS_W"]),
    "rope_index": (P["D_ROPE_INDEX_LSB"], P["D_ROPE_INDEX_W"]),
    "window": (P["D_WINDOW_LSB"], P["POS_W"]),
    "logit_index": (P["D_LOGIT_INDEX_LSB"], P["D_LOGIT_INDEX_W"]),
    "part_pages": (P["D_PART_PAGES_LSB"], P["PART_W"]),
    "part_count": (P["D_PART_COUNT_LSB"], P["PART_W"]),
    "part_first": (P["D_PART_FIRST_LSB"], P["PART_W"]),
    "user_tag": (P["D_USER_TAG_LSB"], P["D_USER_TAG_W"]),
    "smscale": (P["D_SMSCALE_LSB"], P["FP32_W"]),
    "kvfirst": (P["D_KVFIRST_LSB"], P["KVH_W"]),
    "softcap": (P["D_SOFTCAP_BIT"], 1),
    "alibi": (P["D_ALIBI_BIT"], 1),
    "tsize": (P["D_TSIZE_LSB"], P["D_TSIZE_W"]),
    "rsvd7b": (P["D_RSVD7B_BIT"], 1),
    "tindex": (P["D_TINDEX_LSB"], P["D_TINDEX_W"]),
    "bt_addr": (P["D_BT_ADDR_LSB"], P["D_ADDR_FIELD_W"]),
    "q_addr": (P["D_Q_ADDR_LSB"], P["D_ADDR_FIELD_W"]),
    "out_addr": (P["D_OUT_ADDR_LSB"], P["D_ADDR_FIELD_W"]),
    "aux_addr": (P["D_AUX_ADDR_LSB"], P["D_ADDR_FIELD_W"]),
}

CMPL_FIELDS = {
    "user_tag": (P["C_USER_TAG_LSB"], 16),
    "error": (P["C_ERROR_BIT"], 1),
    "nonfinite": (P["C_NONFINITE_BIT"], 1),
    "code": (P["C_CODE_LSB"], P["CODE_W"]),
    "subcode": (P["C_SUBCODE_LSB"], P["SUBCODE_W"]),
    "dindex": (P["C_DINDEX_LSB"], P["C_DINDEX_W"]),
}

HEAD_DIMS = {P["HD_64"]: 64, P["HD_128"]: 128, P["HD_256"]: 256}
PAGE_SIZES = {P["PS_16"]: 16, P["PS_32"]: 32, P["PS_64"]: 64}
HD_CODES = {value: code for code, value in HEAD_DIMS.items()}
PS_CODES = {value: code for code, value in PAGE_SIZES.items()}


def pack_fields(fields, layout, total_bytes):
    word = 0
    for name, value in fields.items():
        lsb, width = layout[name]
        if value < 0 or value >> width:
            raise ValueError(f"{name} = {value} does not fit in {width} bits")
        word |= value << lsb
    return np.frombuffer(word.to_bytes(total_bytes, "little"), dtype=np.uint8).copy()


def unpack_fields(data, layout):
    word = int.from_bytes(bytes(np.asarray(data, dtype=np.uint8)), "little")
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


@dataclasses.dataclass
class Descriptor:
    opcode: int = P["JOB_DECODE"]
    dtype: int = P["DTYPE_FP8"]
    smode: int = P["SMODE_HEAD"]
    hd: int = P["HD_128"]
    ps: int = P["PS_16"]
    fence: int = 0
    bfmt: int = 0
    rsvd0: int = 0
    group: int = 1
    tokens: int = 1
    kvheads: int = 1
    rsvd0b: int = 0
    length: int = 1
    rope_mode: int = 0
    rope_dim: int = 0
    rsvd1: int = 0
    qpos: int = 0
    rope_index: int = 0
    window: int = 0
    logit_index: int = 0
    part_pages: int = 0
    part_count: int = 0
    part_first: int = 0
    user_tag: int = 0
    smscale: int = 0x3F800000
    kvfirst: int = 0
    softcap: int = 0
    alibi: int = 0
    tsize: int = 0
    rsvd7b: int = 0
    tindex: int = 0
    bt_addr: int = 0
    q_addr: int = 0
    out_addr: int = 0
    aux_addr: int = 0

    def pack(self):
        return pack_fields(dataclasses.asdict(self), DESC_FIELDS, P["DESC_BYTES"])

    @classmethod
    def unpack(cls, data):
        return cls(**unpack_fields(data, DESC_FIELDS))

    @property
    def head_dim(self):
        return HEAD_DIMS.get(self.hd)

    @property
    def page_size(self):
        return PAGE_SIZES.get(self.ps)

    @property
    def fp4(self):
        return self.dtype == P["DTYPE_FP4"]

    @property
    def block_bytes(self):
        """B, block-scale bytes per token of an FP4 job, None otherwise."""
        d = self.head_dim
        if not self.fp4 or d is None or self.bfmt not in (P["BFMT_MX"], P["BFMT_NV"]):
            return None
        return d // (32 if self.bfmt == P["BFMT_MX"] else 16)

    @property
    def rope_width(self):
        """Rotated width R, None for a reserved ROPE_DIM."""
        d = self.head_dim
        return d >> self.rope_dim if d and self.rope_dim < 3 else None


def pack_completion(user_tag=0, error=0, nonfinite=0, code=0, subcode=0, dindex=0):
    fields = dict(user_tag=user_tag, error=error, nonfinite=nonfinite, code=code,
                  subcode=subcode, dindex=dindex)
    return pack_fields(fields, CMPL_FIELDS, P["CMPL_BYTES"])
