"""Compiled list decoders for statistics runs.

FixedDecoder runs the algorithm of *Plaster-WUS decoder algorithm* on a batch
of trials and gives the same outcome, list index, RNTI entry, metric and
decoded bits as decoder.decode. FloatDecoder is the floating-point CA-SCL
decoder of reference.scl_decode in its exact (box-plus) mode. Both come from
fastdec.c, which is compiled with the system C compiler on first use.
"""

import ctypes
import hashlib
import os
import shutil
import subprocess
import tempfile
from pathlib import Path

import numpy as np

from . import decoder, polar

SOURCE = Path(__file__).with_name("fastdec.c")
CFLAGS = ["-O2", "-std=c99", "-shared", "-fPIC"]
RESULTS = {0: "HIT", 1: "CRC_FAIL", 2: "EARLY_STOP"}

_library = None


def build_dir():
    """Directory of the compiled library, PLW_FASTDEC_DIR or build/fastdec in the project."""
    configured = os.environ.get("PLW_FASTDEC_DIR")
    if configured:
        return Path(configured)
    return Path(__file__).resolve().parents[3] / "build" / "fastdec"


def library():
    """Compile fastdec.c once per source version and load it."""
    global _library
    if _library is not None:
        return _library
    compiler = os.environ.get("CC") or shutil.which("cc")
    if not compiler or not shutil.which(compiler):
        raise RuntimeError("no C compiler found (cc), the compiled decoders cannot be built")
    text = SOURCE.read_bytes()
    digest = hashlib.sha256(text + " ".join(CFLAGS).encode()).hexdigest()[:16]
    directory = build_dir()
    directory.mkdir(parents=True, exist_ok=True)
    target = directory / f"fastdec_{digest}.so"
    if not target.exists():
        # Build under a private name and rename, so parallel workers never load a partial file
        handle, scratch = tempfile.mkstemp(suffix=".so", dir=directory)
        os.close(handle)
        subprocess.run([compiler, *CFLAGS, "-o", scratch, str(SOURCE), "-lm"], check=True)
        os.replace(scratch, target)
    lib = ctypes.CDLL(str(target))
    i32 = ctypes.c_int32
    pointer = ctypes.c_void_p
    lib.plw_fixed_decode.restype = ctypes.c_int
    lib.plw_fixed_decode.argtypes = [ctypes.c_int, pointer, ctypes.c_int, pointer, ctypes.c_int, ctypes.c_int,
                                     ctypes.c_int, pointer, pointer, i32, pointer, pointer, ctypes.c_int,
                                     pointer, pointer, i32, pointer, pointer, pointer, pointer, pointer, pointer]
    lib.plw_float_decode.restype = ctypes.c_int
    lib.plw_float_decode.argtypes = [ctypes.c_int, pointer, ctypes.c_int, pointer, ctypes.c_int, ctypes.c_int,
                                     pointer, pointer, i32, ctypes.c_int, pointer, pointer, pointer, pointer,
                                     pointer, pointer, pointer]
    _library = lib
    return lib


def _address(array):
    return array.ctypes.data_as(ctypes.c_void_p)


class _Code:
    def __init__(self, frozen, K, A, L, rntis):
        self.frozen = np.ascontiguousarray(np.asarray(frozen, dtype=bool).astype(np.uint8))
        self.N = self.frozen.size
        self.K = K
        self.A = A
        self.L = L
        assert int((self.frozen == 0).sum()) == K and K == A + polar.CRC_LENGTH
        assert L in (1, 2, 4, 8)
        is_crc, value, start = decoder.bit_plan(K, A)
        self.is_crc = np.ascontiguousarray(is_crc.astype(np.int32))
        self.value = np.ascontiguousarray(value.astype(np.int32))
        self.start = int(start)
        entries = sorted((int(index), int(value) & 0xFFFF) for index, value in rntis)
        self.entries = entries
        self.rnti_index = np.array([index for index, _ in entries], dtype=np.int32)
        self.rnti_value = np.array([value for _, value in entries], dtype=np.int32)
        self.lib = library()


class FixedDecoder(_Code):
    """Fixed-point decoder for one code, list size, RNTI set and CRC option."""

    def __init__(self, frozen, K, A, L, rntis, early_stop=True, crc_bits=decoder.CRC_LENGTH):
        super().__init__(frozen, K, A, L, rntis)
        self.early_stop = bool(early_stop)

        # Parity bits checked during the decode, as in the model
        values = [value for _, value in self.entries]
        check = np.zeros(decoder.CRC_LENGTH, dtype=np.uint8)
        expect = np.zeros(decoder.CRC_LENGTH, dtype=np.int32)
        check[:min(decoder.CHECKED_LOW_BITS, crc_bits)] = 1
        for j in range(decoder.CHECKED_LOW_BITS, crc_bits):
            bit_set = {(value >> (decoder.CRC_LENGTH - 1 - j)) & 1 for value in values}
            if len(bit_set) == 1:
                check[j] = 1
                expect[j] = bit_set.pop()
        self.check = check
        self.expect = expect
        self.final_mask = ((1 << crc_bits) - 1) << (decoder.CRC_LENGTH - crc_bits)

    def decode(self, llrs):
        """Decode a (T, N) batch of channel LLRs (-127..127); returns a dict of per-trial arrays.

        result holds 0 for HIT, 1 for CRC_FAIL and 2 for EARLY_STOP. path, rnti and
        metric are -1 and bits zero unless the trial is a HIT.
        """
        llrs = np.ascontiguousarray(np.atleast_2d(llrs), dtype=np.int16)
        count = llrs.shape[0]
        assert llrs.shape[1] == self.N
        out = {name: np.zeros(count, dtype=np.int32) for name in ("result", "path", "rnti", "metric", "selections")}
        out["bits"] = np.zeros((count, self.K), dtype=np.uint8)
        status = self.lib.plw_fixed_decode(
            count, _address(llrs), self.N, _address(self.frozen), self.K, self.L, int(self.early_stop),
            _address(self.is_crc), _address(self.value), self.start, _address(self.check), _address(self.expect),
            len(self.entries), _address(self.rnti_index), _address(self.rnti_value), self.final_mask,
            _address(out["result"]), _address(out["path"]), _address(out["rnti"]), _address(out["metric"]),
            _address(out["selections"]), _address(out["bits"]))
        if status != 0:
            raise ValueError(f"compiled fixed-point decoder refused the batch ({status})")
        return out


class FloatDecoder(_Code):
    """Floating-point CA-SCL decoder, box-plus f, for one code, list size and RNTI set."""

    def decode(self, llrs):
        """Decode a (T, N) batch of float LLRs; result is 0 for HIT and 1 for CRC_FAIL."""
        llrs = np.ascontiguousarray(np.atleast_2d(llrs), dtype=np.float64)
        count = llrs.shape[0]
        assert llrs.shape[1] == self.N
        out = {name: np.zeros(count, dtype=np.int32) for name in ("result", "path", "rnti")}
        out["metric"] = np.zeros(count, dtype=np.float64)
        out["bits"] = np.zeros((count, self.K), dtype=np.uint8)
        status = self.lib.plw_float_decode(
            count, _address(llrs), self.N, _address(self.frozen), self.K, self.L, _address(self.is_crc),
            _address(self.value), self.start, len(self.entries), _address(self.rnti_index),
            _address(self.rnti_value), _address(out["result"]), _address(out["path"]), _address(out["rnti"]),
            _address(out["metric"]), _address(out["bits"]))
        if status != 0:
            raise ValueError(f"compiled floating-point decoder refused the batch ({status})")
        return out
