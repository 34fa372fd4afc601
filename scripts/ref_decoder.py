"""ctypes binding of the fixed-point reference decoder in dv/model."""

import ctypes
import os
import subprocess
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent
MODEL_DIR = ROOT / "dv" / "model"
SOURCES = [MODEL_DIR / "enm_ref_decoder.c"]
DEPENDS = SOURCES + [MODEL_DIR / "enm_ref_decoder.h", MODEL_DIR / "enm_code_tables.h"]

NUM_STEPS = 1054
NUM_POSITIONS = 3 * NUM_STEPS
INFO_BITS = 1048
PAYLOAD_WORDS = 32
CAND_WORDS = 33
LIST_SIZE = 4
MAX_INC_LEN = 1318
NUM_INCS = 5


class DecodeResult(ctypes.Structure):
    _fields_ = [
        ("passed", ctypes.c_int),
        ("rank", ctypes.c_int),
        ("payload", ctypes.c_uint32 * PAYLOAD_WORDS),
        ("paths", ctypes.c_int),
        ("crc_ok", ctypes.c_int * LIST_SIZE),
        ("div_step", ctypes.c_int * LIST_SIZE),
        ("div_state", ctypes.c_int * LIST_SIZE),
        ("parent", ctypes.c_int * LIST_SIZE),
        ("value", ctypes.c_int * LIST_SIZE),
        ("words", (ctypes.c_uint32 * CAND_WORDS) * LIST_SIZE),
    ]


def build_dir():
    return Path(os.environ.get("ENM_BUILD", ROOT / "build")) / "codes"


def build():
    target = build_dir() / "libenm_ref.so"
    newest = max(p.stat().st_mtime for p in DEPENDS)
    if not target.exists() or target.stat().st_mtime < newest:
        target.parent.mkdir(parents=True, exist_ok=True)
        temporary = target.with_suffix(f".{os.getpid()}.so")
        subprocess.run(
            ["gcc", "-O2", "-shared", "-fPIC", "-I", str(MODEL_DIR), "-o", str(temporary)]
            + [str(s) for s in SOURCES],
            check=True,
        )
        temporary.replace(target)
    return target


class ReferenceDecoder:
    def __init__(self):
        lib = ctypes.CDLL(str(build()))
        byte_ptr = ctypes.POINTER(ctypes.c_int8)
        ubyte_ptr = ctypes.POINTER(ctypes.c_uint8)
        word_ptr = ctypes.POINTER(ctypes.c_uint32)
        int_ptr = ctypes.POINTER(ctypes.c_int)
        lib.enm_decode.argtypes = [byte_ptr, ctypes.c_uint, ctypes.POINTER(DecodeResult)]
        lib.enm_list_paths.argtypes = [byte_ptr, ctypes.c_uint, ctypes.c_int, ubyte_ptr, int_ptr, int_ptr, int_ptr]
        lib.enm_crc24.argtypes = [ubyte_ptr, ctypes.c_int]
        lib.enm_crc24.restype = ctypes.c_uint32
        lib.enm_frame_bits.argtypes = [word_ptr, ubyte_ptr]
        lib.enm_encode.argtypes = [ubyte_ptr, ubyte_ptr]
        lib.enm_tx_increment.argtypes = [word_ptr, ctypes.c_int, ubyte_ptr]
        lib.enm_inc_positions.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_uint16)]
        lib.enm_ilv_index.argtypes = [ctypes.c_int, ctypes.c_int]
        lib.enm_scale_llr.argtypes = [ctypes.c_int, ctypes.c_int]
        lib.enm_combine_llr.argtypes = [ctypes.c_int, ctypes.c_int]
        lib.enm_combine_increment.argtypes = [byte_ptr, ctypes.c_int, byte_ptr]
        self.lib = lib

    @staticmethod
    def _ptr(array, ctype):
        return array.ctypes.data_as(ctypes.POINTER(ctype))

    def decode(self, llr, mask):
        llr = np.ascontiguousarray(llr, dtype=np.int8)
        assert llr.shape == (NUM_POSITIONS,)
        result = DecodeResult()
        self.lib.enm_decode(self._ptr(llr, ctypes.c_int8), mask, ctypes.byref(result))
        paths = result.paths
        return {
            "pass": bool(result.passed),
            "rank": result.rank,
            "payload": np.array(result.payload, dtype=np.uint32),
            "paths": paths,
            "crc_ok": [bool(v) for v in result.crc_ok[:paths]],
            "div_step": list(result.div_step[:paths]),
            "div_state": list(result.div_state[:paths]),
            "parent": list(result.parent[:paths]),
            "value": list(result.value[:paths]),
            "words": np.array([list(w) for w in result.words[:paths]], dtype=np.uint32),
        }

    def list_paths(self, llr, mask):
        """Every path of a frame of any length up to the full one, without the CRC."""
        llr = np.ascontiguousarray(llr, dtype=np.int8)
        steps = len(llr) // 3
        assert llr.shape == (3 * steps,)
        bits = np.zeros((LIST_SIZE, steps), dtype=np.uint8)
        value = np.zeros(LIST_SIZE, dtype=np.intc)
        div_step = np.zeros(LIST_SIZE, dtype=np.intc)
        div_state = np.zeros(LIST_SIZE, dtype=np.intc)
        paths = self.lib.enm_list_paths(
            self._ptr(llr, ctypes.c_int8),
            mask,
            steps,
            self._ptr(bits, ctypes.c_uint8),
            self._ptr(value, ctypes.c_int),
            self._ptr(div_step, ctypes.c_int),
            self._ptr(div_state, ctypes.c_int),
        )
        if paths < 0:
            raise ValueError(f"no list decode of {steps} steps")
        return {
            "bits": bits[:paths],
            "value": value[:paths].tolist(),
            "div_step": div_step[:paths].tolist(),
            "div_state": div_state[:paths].tolist(),
        }

    def crc24(self, bits):
        bits = np.ascontiguousarray(bits, dtype=np.uint8)
        return self.lib.enm_crc24(self._ptr(bits, ctypes.c_uint8), len(bits))

    def frame_bits(self, payload):
        payload = np.ascontiguousarray(payload, dtype=np.uint32)
        u = np.zeros(NUM_STEPS, dtype=np.uint8)
        self.lib.enm_frame_bits(self._ptr(payload, ctypes.c_uint32), self._ptr(u, ctypes.c_uint8))
        return u

    def encode(self, u):
        u = np.ascontiguousarray(u, dtype=np.uint8)
        code = np.zeros(NUM_POSITIONS, dtype=np.uint8)
        self.lib.enm_encode(self._ptr(u, ctypes.c_uint8), self._ptr(code, ctypes.c_uint8))
        return code

    def tx_increment(self, payload, inc):
        payload = np.ascontiguousarray(payload, dtype=np.uint32)
        bits = np.zeros(MAX_INC_LEN, dtype=np.uint8)
        length = self.lib.enm_tx_increment(self._ptr(payload, ctypes.c_uint32), inc, self._ptr(bits, ctypes.c_uint8))
        return bits[:length]

    def inc_positions(self, inc):
        positions = np.zeros(MAX_INC_LEN, dtype=np.uint16)
        length = self.lib.enm_inc_positions(inc, self._ptr(positions, ctypes.c_uint16))
        return positions[:length].astype(np.int64)

    def ilv_index(self, inc, i):
        return self.lib.enm_ilv_index(inc, i)

    def scale_llr(self, x, scale):
        return self.lib.enm_scale_llr(int(x), int(scale))

    def combine_llr(self, a, b):
        return self.lib.enm_combine_llr(int(a), int(b))

    def combine_increment(self, soft, inc, llr):
        assert soft.dtype == np.int8 and soft.flags["C_CONTIGUOUS"]
        llr = np.ascontiguousarray(llr, dtype=np.int8)
        self.lib.enm_combine_increment(self._ptr(soft, ctypes.c_int8), inc, self._ptr(llr, ctypes.c_int8))
