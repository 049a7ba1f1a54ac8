"""Bit-exact reference model through ctypes."""

import ctypes
import pathlib
import subprocess

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL_DIR = ROOT / "dv" / "model"


def build(folder):
    """Compile the model's sources into a shared library in folder."""
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    sources = [ROOT / line.strip() for line in (MODEL_DIR / "model.f").read_text().splitlines()
               if line.strip()]
    library = folder / "liblgz_model.so"
    command = ["gcc", "-O2", "-std=c11", "-shared", "-fPIC", "-o", str(library)]
    command += [str(path) for path in sources]
    print("building the model:", " ".join(command), flush=True)
    subprocess.run(command, check=True)
    return library


class Model:
    def __init__(self, library):
        self.lib = ctypes.CDLL(str(library))
        lib = self.lib
        lib.lgz_model_mem_write_block.argtypes = [ctypes.c_int, ctypes.c_longlong,
                                                  ctypes.c_char_p, ctypes.c_int]
        lib.lgz_model_mem_read_block.argtypes = [ctypes.c_int, ctypes.c_longlong,
                                                 ctypes.c_char_p, ctypes.c_int]
        lib.lgz_model_crc24.argtypes = [ctypes.c_int, ctypes.c_char_p, ctypes.c_int]
        lib.lgz_model_mem_read8.argtypes = [ctypes.c_int, ctypes.c_longlong]
        lib.lgz_model_reset()

    def crc24(self, which, bits):
        data = np.asarray(bits, dtype=np.uint8).tobytes()
        return self.lib.lgz_model_crc24(which, data, len(data))

    def decode_job(self, llr, k, e, k0, ncb, half_iters, window, overlap=False):
        """Run one decode job on E signed 8-bit LLRs; return the K hard bits."""
        in_addr, out_addr, rec_addr = 0x10000, 0x40000, 0x50000
        words = [0] * 16
        words[0] = 0x01 | (int(overlap) << 8)
        words[1] = k | (half_iters << 24)
        f1, f2 = self.lib.lgz_model_qpp_f1(k), self.lib.lgz_model_qpp_f2(k)
        words[2] = f1 | (f2 << 16)
        words[3] = e | (window << 24)
        words[4] = k0 | (ncb << 16)
        words[8] = in_addr
        words[12] = out_addr
        words[14] = rec_addr
        for index, word in enumerate(words):
            self.lib.lgz_model_set_desc_word(index, ctypes.c_int32(word & 0xFFFFFFFF).value)
        data = np.asarray(llr, dtype=np.int8).tobytes()
        self.lib.lgz_model_mem_write_block(1, in_addr, data, len(data))
        status = self.lib.lgz_model_run(1, 0)
        if status != 0:
            raise RuntimeError(f"model job failed with status {status}, record word 0 "
                               f"{self.lib.lgz_model_rec_word(0) & 0xFFFFFFFF:#x}")
        out = ctypes.create_string_buffer((k + 7) // 8)
        self.lib.lgz_model_mem_read_block(1, out_addr, out, (k + 7) // 8)
        packed = np.frombuffer(out.raw, dtype=np.uint8)
        return np.unpackbits(packed, bitorder="little")[:k].astype(np.int64)
