#!/usr/bin/env python3
"""Python binding of the Ningbo-GFB reference model."""

import ctypes
import os
import subprocess

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
LIBRARY_NAME = "libngb_model.so"
SOURCES = [os.path.join(ROOT, "dv", "model", name) for name in ("ngb_model.c", "ngb_model.h")]

MAX_BLOCKS = 400
KERNEL_BYTES = 6400
COEFFICIENTS = 113
ODD_COEFFICIENTS = 112
ODD_COEFFICIENT_MAX = 511
KERNEL_WINDOW = 225
SIGNATURE_LENGTH = 32
FREQUENCY_FAILED = -1
FREQUENCY_NOT_VISITED = -2
CONFIG_FIELDS = ("width", "height", "variance_threshold", "coherence_threshold",
                 "target_deviation", "default_frequency", "output_shift", "output_offset",
                 "fill_value", "blend", "quad", "odd_shift", "thin", "thin_threshold",
                 "thin_polarity", "thin_max_iterations")
THIN_MAX_ITERATIONS = 15
THIN_WORD_PIXELS = 64
BLEND_TERMS = ("own", "horizontal", "vertical", "diagonal")


class Sums(ctypes.Structure):
    _fields_ = [("gxx", ctypes.c_uint32), ("gyy", ctypes.c_uint32), ("gxy", ctypes.c_int32),
                ("pixel_sum", ctypes.c_uint32), ("square_sum", ctypes.c_uint32)]

    def as_dict(self):
        return {name: getattr(self, name) for name, _ in self._fields_}


class Config(ctypes.Structure):
    _fields_ = [(name, ctypes.c_uint32) for name in CONFIG_FIELDS]


class ThinStatus(ctypes.Structure):
    _fields_ = [("iterations", ctypes.c_uint32), ("converged", ctypes.c_uint32),
                ("passes", ctypes.c_uint32)]

    def as_dict(self):
        return {name: getattr(self, name) for name, _ in self._fields_}


class Trace(ctypes.Structure):
    _fields_ = [
        ("block_width", ctypes.c_int),
        ("block_height", ctypes.c_int),
        ("sums", Sums * MAX_BLOCKS),
        ("vx", ctypes.c_int32 * MAX_BLOCKS),
        ("vy", ctypes.c_int32 * MAX_BLOCKS),
        ("t", ctypes.c_uint32 * MAX_BLOCKS),
        ("coherence", ctypes.c_uint32 * MAX_BLOCKS),
        ("sx", ctypes.c_int64 * MAX_BLOCKS),
        ("sy", ctypes.c_int64 * MAX_BLOCKS),
        ("orientation", ctypes.c_uint8 * MAX_BLOCKS),
        ("mean", ctypes.c_uint32 * MAX_BLOCKS),
        ("variance", ctypes.c_uint32 * MAX_BLOCKS),
        ("gain", ctypes.c_uint32 * MAX_BLOCKS),
        ("raw_mask", ctypes.c_uint8 * MAX_BLOCKS),
        ("final_mask", ctypes.c_uint8 * MAX_BLOCKS),
        ("signature", (ctypes.c_uint32 * SIGNATURE_LENGTH) * MAX_BLOCKS),
        ("measured_frequency", ctypes.c_int8 * MAX_BLOCKS),
        ("frequency", ctypes.c_uint8 * MAX_BLOCKS),
        ("records", ctypes.c_uint32 * MAX_BLOCKS),
    ]


def _library_path():
    build_dir = os.environ.get("MODEL_BUILD_DIR", "build/model")
    if not os.path.isabs(build_dir):
        build_dir = os.path.join(ROOT, build_dir)
    return os.path.join(build_dir, LIBRARY_NAME)


def _load():
    """Load the shared library, building it first when it is missing or older than its sources."""
    path = os.environ.get("NGB_MODEL_LIBRARY") or _library_path()
    stale = not os.path.exists(path) or any(
        os.path.getmtime(source) > os.path.getmtime(path) for source in SOURCES)
    if stale and not os.environ.get("NGB_MODEL_LIBRARY"):
        build_dir = os.path.relpath(os.path.dirname(path), ROOT)
        subprocess.run(["make", "--no-print-directory", "-f", "dv/model/model.mk",
                        "MODEL_BUILD_DIR=" + build_dir, os.path.join(build_dir, LIBRARY_NAME)],
                       cwd=ROOT, check=True)
    library = ctypes.CDLL(path)

    def declare(name, result, *arguments):
        function = getattr(library, name)
        function.restype = result
        function.argtypes = list(arguments)

    c_int, c_u32, c_i64 = ctypes.c_int, ctypes.c_uint32, ctypes.c_int64
    u8p = ctypes.POINTER(ctypes.c_uint8)
    i8p = ctypes.POINTER(ctypes.c_int8)
    i16p = ctypes.POINTER(ctypes.c_int16)
    i32p = ctypes.POINTER(ctypes.c_int32)
    u32p = ctypes.POINTER(ctypes.c_uint32)
    i64p = ctypes.POINTER(ctypes.c_int64)
    sums_p = ctypes.POINTER(Sums)
    declare("ngb_shift_right", c_i64, c_i64, c_int)
    declare("ngb_cordic", None, c_i64, c_i64, i64p, u32p)
    declare("ngb_block_sums", None, u8p, c_int, c_int, c_int, c_int, sums_p)
    declare("ngb_block_vector", None, sums_p, i32p, i32p, u32p)
    declare("ngb_coherence_of_vector", c_u32, ctypes.c_int32, ctypes.c_int32, c_u32)
    declare("ngb_coherence", c_u32, sums_p)
    declare("ngb_smooth", None, i32p, i32p, c_int, c_int, c_int, c_int, i64p, i64p)
    declare("ngb_angle_bin", c_int, c_u32)
    declare("ngb_orientation_bin", c_int, c_i64, c_i64)
    declare("ngb_mean", c_u32, c_u32)
    declare("ngb_variance", c_u32, c_u32, c_u32)
    declare("ngb_morphology", None, u8p, c_int, c_int, u8p)
    declare("ngb_gain", c_u32, c_u32, c_u32)
    declare("ngb_frequency_signature", None, u8p, c_int, c_int, c_int, c_int, c_int, u32p)
    declare("ngb_frequency_bin", c_int, u32p)
    declare("ngb_fill_in", None, u8p, i8p, c_int, c_int, c_u32, u8p)
    declare("ngb_kernel_select", None, c_int, ctypes.POINTER(c_int), ctypes.POINTER(c_int))
    declare("ngb_canonical_coefficients", None, u8p, c_int, i16p)
    declare("ngb_transformed_kernel", None, u8p, c_int, c_int, i16p)
    declare("ngb_block_kernel", None, u8p, c_int, c_int, i16p)
    declare("ngb_coefficient_file", None, u8p, c_int, c_int, i16p)
    declare("ngb_normalize", ctypes.c_int32, c_u32, c_u32, c_u32)
    declare("ngb_correlate", c_i64, i8p, c_int, c_int, c_int, c_int, i16p)
    declare("ngb_output_pixel", c_u32, c_i64, c_u32, c_u32)
    declare("ngb_blend_weights", None, c_int, c_int, i32p)
    declare("ngb_blend_blocks", None, u8p, c_int, c_int, c_int, c_int, ctypes.POINTER(c_int))
    declare("ngb_blend_sum", c_i64, i64p, i32p)
    declare("ngb_blend_output_pixel", c_u32, c_i64, c_u32, c_u32)
    declare("ngb_odd_sign", c_int, c_int)
    declare("ngb_odd_canonical_coefficients", None, u8p, c_int, i16p)
    declare("ngb_odd_transformed_kernel", None, u8p, c_int, c_int, i16p)
    declare("ngb_odd_block_kernel", None, u8p, c_int, c_int, i16p)
    declare("ngb_odd_coefficient_file", None, u8p, c_int, c_int, i16p)
    declare("ngb_odd_pixel", ctypes.c_int32, c_i64, c_u32)
    declare("ngb_blend_odd_sign", ctypes.c_int32, c_int, c_int)
    declare("ngb_blend_odd_sum", c_i64, i64p, i32p, i32p)
    declare("ngb_blend_odd_pixel", ctypes.c_int32, c_i64, c_u32)
    declare("ngb_record", c_u32, c_int, c_int, c_int, c_u32, c_u32, c_u32)
    declare("ngb_run_job", c_int, ctypes.POINTER(Config), u8p, u8p, u32p, u8p,
            ctypes.POINTER(Trace))
    declare("ngb_run_quad_job", c_int, ctypes.POINTER(Config), u8p, u8p, u8p, u32p, u8p, u8p,
            i64p, ctypes.POINTER(Trace))
    declare("ngb_binarize", None, u8p, u8p, c_int, c_int, c_u32, c_u32, u8p)
    declare("ngb_thin_subiteration", c_int, u8p, c_int, c_int, c_int)
    declare("ngb_thin", ThinStatus, u8p, c_int, c_int, c_u32)
    declare("ngb_bit_row_bytes", c_int, c_int)
    declare("ngb_pack_bits", None, u8p, c_int, c_int, u8p)
    declare("ngb_thin_pass_bound", c_u32, c_int, c_int)
    declare("ngb_run_thin_job", c_int, ctypes.POINTER(Config), u8p, u8p, u8p, u32p, u8p, u8p,
            i64p, u8p, u8p, ctypes.POINTER(ThinStatus), ctypes.POINTER(Trace))
    return library


_lib = _load()


def _pointer(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


def _input(array, dtype):
    return np.ascontiguousarray(array, dtype=dtype)


def _kernel_input(kernel_bytes):
    data = _input(np.frombuffer(bytes(kernel_bytes), dtype=np.uint8)
                  if isinstance(kernel_bytes, (bytes, bytearray)) else kernel_bytes, np.uint8)
    if data.size != KERNEL_BYTES:
        raise ValueError("kernel image holds %d bytes, expected %d" % (data.size, KERNEL_BYTES))
    return data


def _kernel_array(function, kernel_bytes, size, *args):
    """Run a model function on a kernel image and return its int16 output of size values."""
    data = _kernel_input(kernel_bytes)
    out = np.zeros(size, dtype=np.int16)
    function(_pointer(data, ctypes.c_uint8), *args, _pointer(out, ctypes.c_int16))
    return out


def _sums(sums):
    if isinstance(sums, Sums):
        return sums
    return Sums(**sums)


# Arithmetic and orientation

def shift_right(value, amount):
    return _lib.ngb_shift_right(int(value), int(amount))


def cordic(x, y):
    """Return the magnitude and the 16-bit angle."""
    magnitude = ctypes.c_int64()
    angle = ctypes.c_uint32()
    _lib.ngb_cordic(int(x), int(y), ctypes.byref(magnitude), ctypes.byref(angle))
    return magnitude.value, angle.value


def block_sums(frame, br, bc):
    """Return the pass 1 sums of block (br, bc) of a frame of shape (H, W) as a dict."""
    data = _input(frame, np.uint8)
    sums = Sums()
    _lib.ngb_block_sums(_pointer(data, ctypes.c_uint8), data.shape[1], data.shape[0], br, bc,
                        ctypes.byref(sums))
    return sums.as_dict()


def block_vector(sums):
    vx, vy, t = ctypes.c_int32(), ctypes.c_int32(), ctypes.c_uint32()
    _lib.ngb_block_vector(ctypes.byref(_sums(sums)), ctypes.byref(vx), ctypes.byref(vy),
                          ctypes.byref(t))
    return vx.value, vy.value, t.value


def coherence(sums):
    return _lib.ngb_coherence(ctypes.byref(_sums(sums)))


def coherence_of_vector(vx, vy, t):
    return _lib.ngb_coherence_of_vector(vx, vy, t)


def smooth(vx, vy, br, bc):
    """Smooth block (br, bc) of vector fields of shape (BH, BW)."""
    x = _input(vx, np.int32)
    y = _input(vy, np.int32)
    sx, sy = ctypes.c_int64(), ctypes.c_int64()
    _lib.ngb_smooth(_pointer(x, ctypes.c_int32), _pointer(y, ctypes.c_int32), x.shape[1],
                    x.shape[0], br, bc, ctypes.byref(sx), ctypes.byref(sy))
    return sx.value, sy.value


def angle_bin(angle):
    return _lib.ngb_angle_bin(int(angle))


def orientation_bin(sx, sy):
    return _lib.ngb_orientation_bin(int(sx), int(sy))


# Segmentation

def mean(pixel_sum):
    return _lib.ngb_mean(int(pixel_sum))


def variance(pixel_sum, square_sum):
    return _lib.ngb_variance(int(pixel_sum), int(square_sum))


def gain(variance_value, target_deviation):
    return _lib.ngb_gain(int(variance_value), int(target_deviation))


def morphology(raw):
    """Close then open a mask of shape (BH, BW)."""
    data = _input(np.asarray(raw) != 0, np.uint8)
    out = np.zeros_like(data)
    _lib.ngb_morphology(_pointer(data, ctypes.c_uint8), data.shape[1], data.shape[0],
                        _pointer(out, ctypes.c_uint8))
    return out


# Frequency

def frequency_signature(frame, br, bc, orientation):
    data = _input(frame, np.uint8)
    out = np.zeros(SIGNATURE_LENGTH, dtype=np.uint32)
    _lib.ngb_frequency_signature(_pointer(data, ctypes.c_uint8), data.shape[1], data.shape[0],
                                 br, bc, orientation, _pointer(out, ctypes.c_uint32))
    return out


def frequency_bin(signature):
    """Return the bin of a 32-point signature, or -1 when the block fails."""
    data = _input(signature, np.uint32)
    if data.size != SIGNATURE_LENGTH:
        raise ValueError("a signature has %d points" % SIGNATURE_LENGTH)
    return _lib.ngb_frequency_bin(_pointer(data, ctypes.c_uint32))


def fill_in(foreground, measured, default_frequency):
    """Fill failed foreground blocks; measured holds a bin or a negative value."""
    mask = _input(np.asarray(foreground) != 0, np.uint8)
    bins = _input(measured, np.int8)
    out = np.zeros_like(mask)
    _lib.ngb_fill_in(_pointer(mask, ctypes.c_uint8), _pointer(bins, ctypes.c_int8),
                     mask.shape[1], mask.shape[0], default_frequency,
                     _pointer(out, ctypes.c_uint8))
    return out


# Kernels

def kernel_select(orientation):
    o, t = ctypes.c_int(), ctypes.c_int()
    _lib.ngb_kernel_select(orientation, ctypes.byref(o), ctypes.byref(t))
    return o.value, t.value


def canonical_coefficients(kernel_bytes, q):
    return _kernel_array(_lib.ngb_canonical_coefficients, kernel_bytes, COEFFICIENTS, q)


def transformed_kernel(kernel_bytes, q, t):
    out = _kernel_array(_lib.ngb_transformed_kernel, kernel_bytes, KERNEL_WINDOW, q, t)
    return out.reshape(15, 15)


def block_kernel(kernel_bytes, orientation, frequency):
    """Return the 15 x 15 kernel of a block, indexed [dr + 7, dc + 7]."""
    out = _kernel_array(_lib.ngb_block_kernel, kernel_bytes, KERNEL_WINDOW, orientation, frequency)
    return out.reshape(15, 15)


def coefficient_file(kernel_bytes, q, t):
    return _kernel_array(_lib.ngb_coefficient_file, kernel_bytes, COEFFICIENTS, q, t)


# Pass 3

def normalize(pixel, mean_value, gain_value):
    return _lib.ngb_normalize(int(pixel), int(mean_value), int(gain_value))


def correlate(normalized, y, x, kernel):
    data = _input(normalized, np.int8)
    coefficients = _input(kernel, np.int16)
    return _lib.ngb_correlate(_pointer(data, ctypes.c_int8), data.shape[1], data.shape[0], y, x,
                              _pointer(coefficients, ctypes.c_int16))


def output_pixel(acc, output_shift, output_offset):
    return _lib.ngb_output_pixel(int(acc), int(output_shift), int(output_offset))


def blend_weights(y, x):
    """Return the weights of pixel (y, x) in 1024ths, in the order of BLEND_TERMS."""
    out = np.zeros(4, dtype=np.int32)
    _lib.ngb_blend_weights(int(y), int(x), _pointer(out, ctypes.c_int32))
    return out


def blend_blocks(foreground, y, x):
    """Return the (row, column) of the block whose kernel each term of pixel (y, x) takes."""
    mask = _input(np.asarray(foreground) != 0, np.uint8)
    out = (ctypes.c_int * 4)()
    _lib.ngb_blend_blocks(_pointer(mask, ctypes.c_uint8), mask.shape[1], mask.shape[0], int(y),
                          int(x), out)
    return [divmod(index, mask.shape[1]) for index in out]


def blend_sum(acc, weights):
    terms = _input(acc, np.int64)
    weight_values = _input(weights, np.int32)
    return _lib.ngb_blend_sum(_pointer(terms, ctypes.c_int64),
                              _pointer(weight_values, ctypes.c_int32))


def blend_output_pixel(total, output_shift, output_offset):
    return _lib.ngb_blend_output_pixel(int(total), int(output_shift), int(output_offset))


# Quad mode

def odd_sign(orientation):
    """Return the bin sign of the odd kernel of an orientation bin."""
    return _lib.ngb_odd_sign(int(orientation))


def odd_canonical_coefficients(odd_kernel_bytes, q):
    return _kernel_array(_lib.ngb_odd_canonical_coefficients, odd_kernel_bytes, COEFFICIENTS, q)


def odd_transformed_kernel(odd_kernel_bytes, q, t):
    """Return odd kernel q under transform t, without the bin sign."""
    out = _kernel_array(_lib.ngb_odd_transformed_kernel, odd_kernel_bytes, KERNEL_WINDOW, q, t)
    return out.reshape(15, 15)


def odd_block_kernel(odd_kernel_bytes, orientation, frequency):
    """Return the 15 x 15 odd kernel of a block with its bin sign, indexed [dr + 7, dc + 7]."""
    out = _kernel_array(_lib.ngb_odd_block_kernel, odd_kernel_bytes, KERNEL_WINDOW, orientation,
                        frequency)
    return out.reshape(15, 15)


def odd_coefficient_file(odd_kernel_bytes, q, t):
    return _kernel_array(_lib.ngb_odd_coefficient_file, odd_kernel_bytes, COEFFICIENTS, q, t)


def odd_pixel(acc, odd_shift):
    """Return the odd byte of acc_o as a value from -128 to 127."""
    return _lib.ngb_odd_pixel(int(acc), int(odd_shift))


def blend_odd_sign(term_orientation, own_orientation):
    return _lib.ngb_blend_odd_sign(int(term_orientation), int(own_orientation))


def blend_odd_sum(acc, weights, signs):
    terms = _input(acc, np.int64)
    weight_values = _input(weights, np.int32)
    sign_values = _input(signs, np.int32)
    return _lib.ngb_blend_odd_sum(_pointer(terms, ctypes.c_int64),
                                  _pointer(weight_values, ctypes.c_int32),
                                  _pointer(sign_values, ctypes.c_int32))


def blend_odd_pixel(total, odd_shift):
    return _lib.ngb_blend_odd_pixel(int(total), int(odd_shift))


# Python twin of the quad-mode steps, plain integers from the specification

def py_coefficients(kernel_bytes, q):
    """Return the 113 signed 10-bit coefficients of kernel q of a kernel image."""
    data = bytes(bytearray(np.asarray(_kernel_input(kernel_bytes))))
    out = []
    for i in range(COEFFICIENTS):
        word = int.from_bytes(data[16 * (10 * q + i // 12):16 * (10 * q + i // 12) + 16],
                              "little")
        field = (word >> (10 * (i % 12))) & 0x3FF
        out.append(field - 1024 if field >= 512 else field)
    return out


def py_bin_kernel(orientation):
    """Return (o, t) of an orientation bin by the bin table."""
    k = int(orientation) & 15
    if k <= 4:
        return k, 0
    if k <= 8:
        return 8 - k, 1
    if k <= 12:
        return k - 8, 2
    return 16 - k, 3


def py_odd_sign(orientation):
    return -1 if py_bin_kernel(orientation)[1] in (1, 2) else 1


def py_odd_block_kernel(odd_kernel_bytes, orientation, frequency):
    """Return the odd kernel of a block as a 15 x 15 list, indexed [dr + 7][dc + 7]."""
    o, t = py_bin_kernel(orientation)
    coefficients = [max(value, -ODD_COEFFICIENT_MAX)
                    for value in py_coefficients(odd_kernel_bytes, 8 * o + (int(frequency) & 7))]
    offsets = {0: lambda dr, dc: (dr, dc), 1: lambda dr, dc: (dc, dr),
               2: lambda dr, dc: (dc, -dr), 3: lambda dr, dc: (-dr, dc)}
    sign = py_odd_sign(orientation)
    kernel = [[0] * 15 for _ in range(15)]
    for dr in range(-7, 8):
        for dc in range(-7, 8):
            sr, sc = offsets[t](dr, dc)
            s = 15 * (sr + 7) + (sc + 7)
            value = 0 if s == 112 else coefficients[s] if s < 112 else -coefficients[224 - s]
            kernel[dr + 7][dc + 7] = sign * value
    return kernel


def _py_round_shift(value, shift):
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def py_odd_pixel(acc, odd_shift):
    return min(127, max(-128, _py_round_shift(int(acc), int(odd_shift) & 31)))


def py_blend_odd_sign(term_orientation, own_orientation):
    return -1 if abs((int(term_orientation) & 15) - (int(own_orientation) & 15)) > 8 else 1


def py_blend_odd_pixel(total, odd_shift):
    return min(127, max(-128, _py_round_shift(int(total), (int(odd_shift) & 31) + 10)))


def record(orientation, frequency, foreground, coherence_value, mean_value, gain_value):
    return _lib.ngb_record(orientation, frequency, int(bool(foreground)), coherence_value,
                           mean_value, gain_value)


def decode_records(records):
    """Split records into a dict of NumPy arrays, one per field."""
    r = np.asarray(records, dtype=np.uint32)
    return {
        "orientation": r & 15,
        "frequency": (r >> 4) & 7,
        "foreground": (r >> 7) & 1,
        "coherence": (r >> 8) & 255,
        "mean": (r >> 16) & 255,
        "gain": (r >> 24) & 255,
    }


# Whole job

class JobError(Exception):
    pass


def _job_config(frame, registers):
    """Return a frame as uint8 and the Config of a job on it, refusing unknown registers."""
    data = _input(frame, np.uint8)
    height, width = data.shape
    unknown = set(registers) - set(CONFIG_FIELDS[2:])
    if unknown:
        raise TypeError("unknown registers: %s" % ", ".join(sorted(unknown)))
    return data, Config(width=width, height=height, **registers)


def _job_records(status, records, height, width):
    """Raise JobError on a failed job, else return its records of shape (BH, BW), BH and BW."""
    if status != 0:
        raise JobError("the job ends with error cause %d" % status)
    bh, bw = height // 16, width // 16
    return records[:bh * bw].reshape(bh, bw), bh, bw


def run_job(frame, kernel_bytes, trace=False, **registers):
    """Run one job over a frame of shape (H, W).

    registers are the shadowed job registers by their config field name, each defaulting to
    its reset value 0. blend=1 selects blend mode. quad and odd_shift are taken but no odd
    image is made, see run_quad_job. Returns records of shape (BH, BW), the image of shape
    (H, W) and, with trace, a dict of per-block intermediate values.
    """
    data, config = _job_config(frame, registers)
    height, width = data.shape
    kernels = _kernel_input(kernel_bytes)
    records = np.zeros(MAX_BLOCKS, dtype=np.uint32)
    image = np.zeros((height, width), dtype=np.uint8)
    trace_struct = Trace() if trace else None
    status = _lib.ngb_run_job(ctypes.byref(config), _pointer(data, ctypes.c_uint8),
                              _pointer(kernels, ctypes.c_uint8),
                              _pointer(records, ctypes.c_uint32),
                              _pointer(image, ctypes.c_uint8),
                              ctypes.byref(trace_struct) if trace else None)
    records, bh, bw = _job_records(status, records, height, width)
    if not trace:
        return records, image, None
    return records, image, _trace_dict(trace_struct, bh, bw)


def run_quad_job(frame, kernel_bytes, odd_kernel_bytes, trace=False, **registers):
    """Run one job with the odd image over a frame of shape (H, W).

    quad defaults to 1 here. Returns records of shape (BH, BW), the image, the odd image as
    int8 of shape (H, W) and, with trace, the dict of run_job with the odd sum of every pixel
    added as odd_sum, shape (H, W).
    """
    registers.setdefault("quad", 1)
    data, config = _job_config(frame, registers)
    height, width = data.shape
    kernels = _kernel_input(kernel_bytes)
    odd_kernels = _kernel_input(odd_kernel_bytes)
    records = np.zeros(MAX_BLOCKS, dtype=np.uint32)
    image = np.zeros((height, width), dtype=np.uint8)
    odd_image = np.zeros((height, width), dtype=np.uint8)
    odd_sums = np.zeros((height, width), dtype=np.int64)
    trace_struct = Trace() if trace else None
    status = _lib.ngb_run_quad_job(ctypes.byref(config), _pointer(data, ctypes.c_uint8),
                                   _pointer(kernels, ctypes.c_uint8),
                                   _pointer(odd_kernels, ctypes.c_uint8),
                                   _pointer(records, ctypes.c_uint32),
                                   _pointer(image, ctypes.c_uint8),
                                   _pointer(odd_image, ctypes.c_uint8),
                                   _pointer(odd_sums, ctypes.c_int64),
                                   ctypes.byref(trace_struct) if trace else None)
    records, bh, bw = _job_records(status, records, height, width)
    odd_image = odd_image.view(np.int8)
    if not trace:
        return records, image, odd_image, None
    values = _trace_dict(trace_struct, bh, bw)
    values["odd_sum"] = odd_sums
    return records, image, odd_image, values


def run_thin_job(frame, kernel_bytes, odd_kernel_bytes=None, trace=False, **registers):
    """Run one job with the bit images of thin mode over a frame of shape (H, W).

    thin defaults to 1 here, and odd_kernel_bytes is needed only with quad=1. Returns records
    of shape (BH, BW), the image, the odd image as int8 (0 with quad clear), the binary image
    and the skeleton in the memory layout as uint8 of shape (H, bit_row_bytes(W)), the status
    as a dict of iterations, converged and passes, and with trace the dict of run_quad_job.
    With thin=0 both bit images and the status are 0.
    """
    registers.setdefault("thin", 1)
    data, config = _job_config(frame, registers)
    height, width = data.shape
    kernels = _kernel_input(kernel_bytes)
    odd_kernels = _kernel_input(odd_kernel_bytes) if odd_kernel_bytes is not None else None
    if (config.quad & 1) and odd_kernels is None:
        raise ValueError("a job with quad=1 needs the odd kernels")
    records = np.zeros(MAX_BLOCKS, dtype=np.uint32)
    image = np.zeros((height, width), dtype=np.uint8)
    odd_image = np.zeros((height, width), dtype=np.uint8)
    odd_sums = np.zeros((height, width), dtype=np.int64)
    binary = np.zeros((height, bit_row_bytes(width)), dtype=np.uint8)
    skeleton = np.zeros((height, bit_row_bytes(width)), dtype=np.uint8)
    status = ThinStatus()
    trace_struct = Trace() if trace else None
    code = _lib.ngb_run_thin_job(ctypes.byref(config), _pointer(data, ctypes.c_uint8),
                                 _pointer(kernels, ctypes.c_uint8),
                                 _pointer(odd_kernels, ctypes.c_uint8)
                                 if odd_kernels is not None else None,
                                 _pointer(records, ctypes.c_uint32),
                                 _pointer(image, ctypes.c_uint8),
                                 _pointer(odd_image, ctypes.c_uint8),
                                 _pointer(odd_sums, ctypes.c_int64),
                                 _pointer(binary, ctypes.c_uint8),
                                 _pointer(skeleton, ctypes.c_uint8), ctypes.byref(status),
                                 ctypes.byref(trace_struct) if trace else None)
    records, bh, bw = _job_records(code, records, height, width)
    odd_image = odd_image.view(np.int8)
    values = None
    if trace:
        values = _trace_dict(trace_struct, bh, bw)
        values["odd_sum"] = odd_sums
    return records, image, odd_image, binary, skeleton, status.as_dict(), values


# Binarization and thinning

def binarize(image, final_mask, threshold, polarity):
    """Return the 0/1 binary image of an enhanced image of shape (H, W).

    final_mask holds the final foreground bit of every block, shape (ceil(H/16), ceil(W/16)).
    """
    data = _input(image, np.uint8)
    height, width = data.shape
    mask = _input(final_mask, np.uint8)
    if mask.shape != ((height + 15) // 16, (width + 15) // 16):
        raise ValueError("final_mask has shape %s for an image of %s" % (mask.shape, data.shape))
    out = np.zeros((height, width), dtype=np.uint8)
    _lib.ngb_binarize(_pointer(data, ctypes.c_uint8), _pointer(mask, ctypes.c_uint8), width,
                      height, int(threshold), int(polarity), _pointer(out, ctypes.c_uint8))
    return out


def thin_subiteration(pixels, subiteration):
    """Return a 0/1 image after one subiteration (0 first, 1 second) and the pixels removed."""
    out = _input(pixels, np.uint8).copy()
    height, width = out.shape
    removed = _lib.ngb_thin_subiteration(_pointer(out, ctypes.c_uint8), width, height,
                                         int(subiteration))
    return out, removed


def thin(pixels, max_iterations):
    """Return the skeleton of a 0/1 image and the status dict (iterations, converged, passes)."""
    out = _input(pixels, np.uint8).copy()
    height, width = out.shape
    status = _lib.ngb_thin(_pointer(out, ctypes.c_uint8), width, height, int(max_iterations))
    return out, status.as_dict()


def bit_row_bytes(width):
    return _lib.ngb_bit_row_bytes(int(width))


def pack_bits(pixels):
    """Return a 0/1 image of shape (H, W) in the memory layout, shape (H, bit_row_bytes(W))."""
    data = _input(pixels, np.uint8)
    height, width = data.shape
    out = np.zeros((height, bit_row_bytes(width)), dtype=np.uint8)
    _lib.ngb_pack_bits(_pointer(data, ctypes.c_uint8), width, height,
                       _pointer(out, ctypes.c_uint8))
    return out


def unpack_bits(packed, width):
    """Return the 0/1 image of shape (H, W) held by a bit image in the memory layout."""
    data = _input(packed, np.uint8)
    return np.unpackbits(data, axis=1, bitorder="little")[:, :width].copy()


def thin_pass_bound(width, height):
    return _lib.ngb_thin_pass_bound(int(width), int(height))


def thin_status_word(status):
    """Return THIN_STATUS as the register reads, from a status dict."""
    return (status["iterations"] & 15) | ((status["converged"] & 1) << 8)


def _trace_dict(trace, bh, bw):
    blocks = bh * bw

    def field(name, dtype):
        return np.ctypeslib.as_array(getattr(trace, name)).astype(dtype)[:blocks].reshape(bh, bw)

    sums = np.ctypeslib.as_array(trace.sums)[:blocks]
    out = {name: sums[name].reshape(bh, bw).astype(np.int64)
           for name in ("gxx", "gyy", "gxy", "pixel_sum", "square_sum")}
    for name, dtype in (("vx", np.int64), ("vy", np.int64), ("t", np.int64),
                        ("coherence", np.int64), ("sx", np.int64), ("sy", np.int64),
                        ("orientation", np.int64), ("mean", np.int64), ("variance", np.int64),
                        ("gain", np.int64), ("raw_mask", np.uint8), ("final_mask", np.uint8),
                        ("measured_frequency", np.int64), ("frequency", np.int64),
                        ("records", np.uint32)):
        out[name] = field(name, dtype)
    out["signature"] = np.ctypeslib.as_array(trace.signature)[:blocks].reshape(
        bh, bw, SIGNATURE_LENGTH).astype(np.int64)
    return out


# File formats

def read_hex64_bytes(path):
    """Read $readmemh text of 64-bit little-endian words into bytes."""
    data = bytearray()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("//")[0].strip()
            if not text:
                continue
            if text.startswith("@"):
                raise ValueError("%s:%d: address records are not supported" % (path, number))
            data += int(text, 16).to_bytes(8, "little")
    return bytes(data)


def read_frame(path, width, height):
    data = read_hex64_bytes(path)
    if len(data) != width * height:
        raise ValueError("%s holds %d bytes, expected %d" % (path, len(data), width * height))
    return np.frombuffer(data, dtype=np.uint8).reshape(height, width).copy()


def read_kernels(path):
    """Read kernels.hex or kernels_odd.hex."""
    data = read_hex64_bytes(path)
    if len(data) != KERNEL_BYTES:
        raise ValueError("%s holds %d bytes, expected %d" % (path, len(data), KERNEL_BYTES))
    return np.frombuffer(data, dtype=np.uint8).copy()
