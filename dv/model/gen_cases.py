#!/usr/bin/env python3
# Test case generator

import argparse
import copy
import os
import sys

import numpy as np

# Keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wf_case import (CTRL_RUN, REG_CTRL, REG_ERR_INFO, REG_ID, REG_IRQ_ENABLE,  # noqa: E402
                     REG_IRQ_STATUS, REG_JOB_ADDR, REG_JOB_PUSH, REG_JOBS_DONE, REG_STATUS,
                     Case, read_map)
from wf_cycles import JobModel, Latencies  # noqa: E402
from wf_layer import (OP_CONV, OP_DWCONV, OP_FC, SLOT_WORDS, Layer, layer_acc,  # noqa: E402
                      run_layer)
from wf_schedule import build_schedule  # noqa: E402

CASES = {}


def case(name, committed=True):
    def register(function):
        CASES[name] = (function, committed)
        return function
    return register


# Layer construction

def random_values(rng, shape, wide, zero_fraction=0.0):
    low, high = (-32768, 32768) if wide else (-128, 128)
    values = rng.integers(low, high, size=shape, dtype=np.int64)
    if zero_fraction:
        values[rng.random(shape) < zero_fraction] = 0
    return values


def fit_tile_rows(layer):
    """Return the largest even T whose input and output rows fit one slot."""
    best = 2
    limit = layer.out_h + (layer.out_h & 1)
    for t in range(2, min(limit, 254) + 1, 2):
        in_rows = layer.in_h if layer.casin else min(layer.in_h, (t - 1) * layer.stride + layer.kh)
        stored = layer.st_h if layer.casout else (t // 2 if layer.pool else t)
        if in_rows * layer.in_rw <= SLOT_WORDS and stored * layer.out_rw <= SLOT_WORDS:
            best = t
    return best


def set_scale(layer, inputs, rng, spread=1.3):
    """Choose bias and FP32 scales so that outputs cover the range with some saturation."""
    layer.bias = rng.integers(-2000, 2000, size=layer.out_c, dtype=np.int64)
    if layer.op == OP_FC:
        acc = layer_acc(layer, inputs.reshape(-1)).reshape(-1, layer.out_c)
    else:
        acc = layer_acc(layer, inputs).reshape(-1, layer.out_c)
    top = 32767 if layer.out16 else 127
    level = np.percentile(np.abs(acc + layer.bias), 99, axis=0)
    level = np.where(level < 1, 1, level)
    layer.scale = (top * spread / level).astype(np.float32)


def make_layer(c, in_h, in_w, in_c, out_c, op=OP_CONV, k=3, stride=1, pad=None,
               act16=False, wgt16=False, out16=False, relu=False, pool=False,
               t=None, tg=None, dbl=True, inputs=None, weights=None, place_input=True,
               zero_fraction=0.0, in_addr=None, out_addr=None, **fields):
    """Build a layer with random operands, placed in the case memory."""
    rng = c.rng
    if pad is None:
        pad = k // 2
    pads = pad if isinstance(pad, tuple) else (pad, pad, pad, pad)
    layer = Layer(op=op, act16=act16, wgt16=wgt16, out16=out16, relu=relu, pool=pool,
                  stride2=stride == 2, kh=k, kw=k, padt=pads[0], padb=pads[1], padl=pads[2],
                  padr=pads[3], in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c)
    if op == OP_FC:
        layer.kh = layer.kw = 1
        layer.padt = layer.padb = layer.padl = layer.padr = 0
        layer.in_w = layer.in_h = 1
    for key, value in fields.items():
        setattr(layer, key, value)

    # Draw the operands
    if inputs is None:
        shape = (in_c,) if op == OP_FC else (in_h, in_w, in_c)
        inputs = random_values(rng, shape, act16, zero_fraction)
    if weights is None:
        if op == OP_DWCONV:
            shape = (out_c, k, k)
        elif op == OP_FC:
            shape = (out_c, in_c)
        else:
            shape = (out_c, k, k, in_c)
        weights = random_values(rng, shape, wgt16)
    layer.weights = np.asarray(weights, dtype=np.int64)
    if layer.bias is None:
        set_scale(layer, np.asarray(inputs).reshape((1, 1, -1) if op == OP_FC else
                                                    np.asarray(inputs).shape), rng)

    # Choose the tiles
    if op != OP_FC:
        layer.t = t if t is not None else fit_tile_rows(layer)
        if tg is None:
            tg = max(1, min(layer.ngroups, 2048 // layer.group_words))
        layer.tg = tg
        layer.in_dbl = dbl and len(layer.row_tiles) > 1 and not layer.casin
        layer.out_dbl = dbl and len(layer.row_tiles) > 1 and not layer.casout
    layer.in_a, layer.in_b, layer.out_a, layer.out_b = 0, 1, 2, 3

    # Place maps and weights
    if "in_pitch" not in fields:
        layer.in_pitch = layer.in_w * layer.in_wpp
    if "out_pix" not in fields:
        layer.out_pix = layer.out_wpp
    if "out_pitch" not in fields:
        layer.out_pitch = layer.st_w * layer.out_pix
    if not layer.casin:
        if in_addr is None:
            in_addr = c.alloc(8 * layer.in_h * layer.in_pitch)
        layer.in_addr = in_addr
        if place_input:
            grid = np.asarray(inputs).reshape((1, 1, -1)) if op == OP_FC else np.asarray(inputs)
            c.put_map(layer.in_addr, layer.in_pitch, grid, act16)
    layer.w_addr = c.alloc(8 * layer.ngroups * layer.group_words)
    if not layer.casout:
        if out_addr is None:
            out_addr = c.alloc(8 * layer.st_h * layer.out_pitch)
        layer.out_addr = out_addr
    return layer


def single_job(c, layers, irq_bits=0x1):
    job = c.add_job(layers)
    c.finish()
    c.standard_start(axi_seed=c.seed)
    c.push(job)
    c.standard_end(irq_bits)
    return c


# Cases

@case("conv3x3_s1_pad1_int8")
def conv3x3_s1_pad1_int8():
    c = Case("conv3x3_s1_pad1_int8", 101)
    layer = make_layer(c, 8, 8, 8, 8, k=3, stride=1, pad=1)
    return single_job(c, [layer])


@case("conv3x3_s2_pad1_int8")
def conv3x3_s2_pad1_int8():
    c = Case("conv3x3_s2_pad1_int8", 102)
    layer = make_layer(c, 16, 16, 16, 16, k=3, stride=2, pad=1, relu=True)
    return single_job(c, [layer])



def read_back(c, layer):
    """Return the input map of a placed layer as it lies in the case memory."""
    return read_map(c.state, layer.in_addr, layer.in_pitch, layer.in_h, layer.in_w, layer.in_c,
                    layer.act16)


def chain_inputs(layer, inputs):
    return run_layer(layer, inputs.reshape(1, 1, -1) if layer.op == OP_FC else inputs)


def next_layer(c, previous, previous_inputs, out_c, **options):
    """Build a layer that reads the stored output of the previous layer."""
    inputs = chain_inputs(previous, previous_inputs)
    height, width, channels = inputs.shape
    layer = make_layer(c, height, width, channels, out_c, inputs=inputs, place_input=False,
                       in_addr=previous.out_addr, act16=previous.out16, **options)
    return layer, inputs


def predict_job_total(layers, inputs):
    """Predict the cycles of a job run alone, for placing aborts and resets."""
    schedules = [build_schedule(layer, x) for layer, x in zip(layers, inputs)]
    jobs = [{"desc_addr": 0x100, "layers": layers, "schedules": schedules}]
    return sum(r.total for r in JobModel(jobs).run())


@case("conv_int16")
def conv_int16():
    c = Case("conv_int16", 103)
    layers = [
        make_layer(c, 10, 10, 12, 12, act16=True, wgt16=True, out16=True),
        make_layer(c, 10, 10, 12, 8, act16=True, wgt16=False, out16=False, relu=True),
        make_layer(c, 10, 10, 20, 8, act16=False, wgt16=True, out16=True),
    ]
    return single_job(c, layers)


@case("corner_min_values")
def corner_min_values():
    c = Case("corner_min_values", 104)
    minimum8 = np.full((6, 6, 16), -128)
    minimum16 = np.full((6, 6, 16), -32768)

    # Products of -32768 by -32768 over 144 taps wrap the accumulator
    layers = [
        make_layer(c, 6, 6, 16, 8, inputs=minimum8, weights=np.full((8, 3, 3, 16), -128)),
        make_layer(c, 6, 6, 16, 8, act16=True, wgt16=True, out16=True, inputs=minimum16,
                   weights=np.full((8, 3, 3, 16), -32768)),
        make_layer(c, 6, 6, 16, 8, act16=True, inputs=minimum16,
                   weights=np.full((8, 3, 3, 16), -128)),
    ]
    return single_job(c, layers)


@case("zero_filter")
def zero_filter():
    c = Case("zero_filter", 105)
    weights = c.rng.integers(-128, 128, size=(16, 3, 3, 8))
    weights[3] = 0
    weights[8:16] = 0
    layer = make_layer(c, 8, 8, 8, 16, weights=weights)
    return single_job(c, [layer])


@case("dense_worst")
def dense_worst():
    c = Case("dense_worst", 106)
    layers = [
        make_layer(c, 8, 8, 16, 8, inputs=np.full((8, 8, 16), 85),
                   weights=np.full((8, 3, 3, 16), 85)),
        make_layer(c, 6, 6, 8, 8, act16=True, wgt16=True, out16=True,
                   inputs=np.full((6, 6, 8), 0x5555), weights=np.full((8, 3, 3, 8), 0x5555)),
    ]
    return single_job(c, layers)


@case("odd_height_r10")
def odd_height_r10():
    c = Case("odd_height_r10", 107)
    layers = [
        make_layer(c, 9, 9, 8, 8, t=4),
        make_layer(c, 9, 9, 16, 8, t=10, wgt16=True),
        make_layer(c, 7, 10, 8, 8, t=8, act16=True),
    ]
    return single_job(c, layers)


@case("mixed_terms_r11")
def mixed_terms_r11():
    c = Case("mixed_terms_r11", 108)
    weights = c.rng.integers(-128, 128, size=(8, 3, 3, 16))
    weights[0, :, :, 0] = 1
    weights[1, :, :, 0] = 85
    inputs = c.rng.integers(-128, 128, size=(8, 8, 16))
    inputs[:, :, 0] = c.rng.choice([1, 3, 85, -128, 0], size=(8, 8))
    layer = make_layer(c, 8, 8, 16, 8, inputs=inputs, weights=weights)
    return single_job(c, [layer])


@case("dw_s2_pad_edge")
def dw_s2_pad_edge():
    c = Case("dw_s2_pad_edge", 109)
    layers = [
        make_layer(c, 15, 15, 16, 16, op=OP_DWCONV, k=3, stride=2, pad=(1, 2, 1, 2)),
        make_layer(c, 12, 11, 24, 24, op=OP_DWCONV, k=5, stride=2, pad=(2, 3, 3, 0),
                   act16=True, wgt16=True, relu=True),
        make_layer(c, 9, 9, 8, 8, op=OP_DWCONV, k=3, stride=2, pad=(0, 0, 0, 0)),
    ]
    return single_job(c, layers)


@case("fc_2400_int8")
def fc_2400_int8():
    c = Case("fc_2400_int8", 110)
    layer = make_layer(c, 1, 1, 2400, 12, op=OP_FC)
    return single_job(c, [layer])


@case("fc_wgt16_two_slots_r5")
def fc_wgt16_two_slots_r5():
    c = Case("fc_wgt16_two_slots_r5", 111)
    layer = make_layer(c, 1, 1, 600, 24, op=OP_FC, wgt16=True, out16=True)
    assert layer.ngroups * layer.group_words > 2048
    return single_job(c, [layer])


@case("pool_odd_r4")
def pool_odd_r4():
    c = Case("pool_odd_r4", 112)
    layers = [
        make_layer(c, 7, 7, 8, 8, pool=True, relu=True),
        make_layer(c, 6, 9, 8, 16, pool=True),
        make_layer(c, 9, 6, 8, 8, pool=True, out16=True, t=4),
    ]
    assert (layers[0].st_h, layers[0].st_w) == (3, 3)
    return single_job(c, layers)


@case("masks_r6")
def masks_r6():
    c = Case("masks_r6", 113)
    first = make_layer(c, 12, 12, 8, 12)
    second, second_in = next_layer(c, first, read_back(c, first), 16)
    third, _ = next_layer(c, second, second_in, 4)
    return single_job(c, [first, second, third])



@case("multi_tile_dbl", committed=False)
def multi_tile_dbl():
    c = Case("multi_tile_dbl", 114)
    layer = make_layer(c, 24, 24, 16, 32, t=4, tg=2, relu=True)
    assert len(layer.row_tiles) > 2 and len(layer.weight_tiles) == 2
    return single_job(c, [layer])


@case("chain3_fence")
def chain3_fence():
    c = Case("chain3_fence", 115)
    first = make_layer(c, 16, 16, 8, 16, t=4, relu=True)
    second, second_in = next_layer(c, first, read_back(c, first), 16, t=4, stride=2)
    third, _ = next_layer(c, second, second_in, 8, t=2)
    return single_job(c, [first, second, third])


@case("cascade_pair")
def cascade_pair():
    c = Case("cascade_pair", 116)
    first = make_layer(c, 8, 8, 8, 16, casout=True, relu=True)
    first.out_addr = 0
    inputs = chain_inputs(first, read_back(c, first))
    second = make_layer(c, 8, 8, 16, 8, inputs=inputs, place_input=False, casin=True,
                        stride=2)
    second.in_a, second.out_a = first.out_a, 0
    second.t = max(second.t, second.out_h + (second.out_h & 1))
    first.next_s2 = second.s2
    return single_job(c, [first, second])


@case("chain6_1x1")
def chain6_1x1():
    c = Case("chain6_1x1", 122)

    # Alternate the slots of six short 1x1 layers chained through SoC memory
    layer = make_layer(c, 4, 4, 8, 8, k=1, pad=0, relu=True)
    layers = [layer]
    inputs = read_back(c, layer)
    for index in range(1, 6):
        layer, inputs = next_layer(c, layer, inputs, 8, k=1, pad=0, relu=True)
        layers.append(layer)
    for index, layer in enumerate(layers):
        layer.in_a, layer.out_a = index & 1, 2 + (index & 1)
    return single_job(c, layers)


@case("column_strips_r5")
def column_strips_r5():
    c = Case("column_strips_r5", 117)
    height, width, channels, filters = 8, 24, 16, 8
    inputs = c.rng.integers(-128, 128, size=(height, width, channels))
    whole = make_layer(c, height, width, channels, filters, inputs=inputs)
    in_pitch = whole.in_pitch
    strips = []
    for x_lo, x_hi in ((0, 12), (12, 24)):
        left = 1 if x_lo == 0 else 0
        right = 1 if x_hi == width else 0
        first_col = x_lo - 1 + left
        last_col = x_hi + 1 - right
        strip = make_layer(c, height, last_col - first_col, channels, filters,
                           inputs=inputs[:, first_col:last_col], weights=whole.weights,
                           pad=(1, 1, left, right), place_input=False,
                           in_addr=whole.in_addr + 8 * first_col * whole.in_wpp,
                           out_addr=whole.out_addr + 8 * x_lo * whole.out_pix,
                           in_pitch=in_pitch, out_pitch=whole.out_pitch)
        strip.bias, strip.scale = whole.bias, whole.scale
        strips.append(strip)
    reference = run_layer(whole, inputs)
    job = c.add_job(strips)
    joined = read_map(c.state, whole.out_addr, whole.out_pitch, height, width, filters, False)
    assert np.array_equal(joined, reference), "strips differ from the whole layer"
    c.finish()
    c.standard_start(axi_seed=c.seed)
    c.push(job)
    c.standard_end()
    return c


@case("r1_requant")
def r1_requant():
    c = Case("r1_requant", 118)
    inputs = c.rng.integers(-4, 5, size=(8, 8, 8))
    inputs[0, 0, 0] = 3
    inputs[0, 0, 1] = 2
    weights = np.zeros((8, 1, 1, 8), dtype=np.int64)
    weights[0, 0, 0, 0] = 1
    weights[1, 0, 0, 1] = 1
    weights[2:, 0, 0, :] = c.rng.integers(-3, 4, size=(6, 8))
    layer = make_layer(c, 8, 8, 8, 8, k=1, pad=0, inputs=inputs, weights=weights)
    layer.bias = np.zeros(8, dtype=np.int64)
    layer.bias[1] = 12000
    layer.scale = np.full(8, np.float32(0.5), dtype=np.float32)
    layer.scale[0] = np.array([0x3F555556], dtype=np.uint32).view(np.float32)[0]
    layer.scale[1] = np.float32(14850953 * 2.0 ** -32)
    outputs = run_layer(layer, inputs)
    assert outputs[0, 0, 0] == 2 and outputs[0, 0, 1] == 42
    return single_job(c, [layer])


@case("radar_concurrent")
def radar_concurrent():
    c = Case("radar_concurrent", 119)
    layer = make_layer(c, 16, 16, 16, 16, t=4)
    frame_words = 512
    radar = c.alloc(8 * frame_words * 2, align=4096)
    job = c.add_job([layer])
    c.finish()
    c.may_write.append((radar, radar + 8 * frame_words * 2))
    c.total_tolerance = None
    c.notes.append("radar frames share the memory model, so TOTAL is reported only")
    c.standard_start(axi_seed=c.seed)
    c.line(f"radar {radar:x} {frame_words} 600 6")
    c.push(job)
    c.standard_end()
    return c


@case("r8_store_bound_1x1", committed=False)
def r8_store_bound_1x1():
    c = Case("r8_store_bound_1x1", 120)

    # One-term operands keep every step at Lmin, so the stores set the pace
    powers = np.array([0, 1, -1, 2, -4, 8, -16, 32, -64, -128])
    inputs = c.rng.choice(powers, size=(32, 32, 16))
    weights = c.rng.choice(powers, size=(32, 1, 1, 16))
    layer = make_layer(c, 32, 32, 16, 32, k=1, pad=0, inputs=inputs, weights=weights)
    return single_job(c, [layer])


@case("out16_drain_1x1")
def out16_drain_1x1():
    c = Case("out16_drain_1x1", 149)

    # One-term operands keep a pass at 12 cycles, so the drain of its 16 INT16 pixels sets
    # the pace
    powers = np.array([0, 1, -1, 2, -4, 8, -16, 32, -64, -128])
    inputs = c.rng.choice(powers, size=(16, 16, 16))
    weights = c.rng.choice(powers, size=(32, 1, 1, 16))
    layer = make_layer(c, 16, 16, 16, 32, k=1, pad=0, out16=True, inputs=inputs,
                       weights=weights)
    return single_job(c, [layer])


def toggle_pair(name, dense):
    c = Case(name, 121)
    rng = np.random.default_rng(1210)
    base = rng.integers(1, 128, size=(32, 32, 16)) * rng.choice([-1, 1], size=(32, 32, 16))
    if not dense:
        base[rng.random(base.shape) < 0.5] = 0
    weights = rng.integers(-128, 128, size=(16, 3, 3, 16))
    layer = make_layer(c, 32, 32, 16, 16, inputs=base, weights=weights)
    return single_job(c, [layer])


@case("toggle_zero50", committed=False)
def toggle_zero50():
    return toggle_pair("toggle_zero50", dense=False)


@case("toggle_dense", committed=False)
def toggle_dense():
    return toggle_pair("toggle_dense", dense=True)



# Descriptor limits and errors

def variant(layer, **fields):
    copy_of = copy.copy(layer)
    for key, value in fields.items():
        setattr(copy_of, key, value)
    return copy_of


def error_variants(c):
    """Return (name, layers, failing index, code) for one past every descriptor limit."""
    conv = make_layer(c, 8, 8, 8, 8, t=8)
    fc = make_layer(c, 1, 1, 40, 8, op=OP_FC)
    dw = make_layer(c, 8, 8, 8, 8, op=OP_DWCONV, t=8)
    wide = make_layer(c, 8, 8, 8, 16, t=8)
    in_end = conv.in_addr + 8 * conv.in_h * conv.in_pitch
    single = [
        ("op3", variant(conv, op=3), 0x10),
        ("fc_pool", variant(fc, pool=True), 0x10),
        ("fc_casin", variant(fc, casin=True), 0x10),
        ("kernel_height_0", variant(conv, kh=0), 0x11),
        ("fc_kernel_3", variant(fc, kw=3), 0x11),
        ("fc_padding", variant(fc, padl=1), 0x11),
        ("fc_stride2", variant(fc, stride2=True), 0x11),
        ("in_c_0", variant(conv, in_c=0), 0x12),
        ("padded_input_below_kernel", variant(conv, in_w=2, padl=0, padr=0), 0x12),
        ("dw_channels_differ", variant(dw, out_c=16), 0x12),
        ("fc_width_2", variant(fc, in_w=2), 0x12),
        ("pooled_width_0", variant(conv, kw=1, in_w=1, padl=0, padr=0, pool=True), 0x12),
        ("in_pitch_short", variant(conv, in_pitch=conv.in_w * conv.in_wpp - 1), 0x12),
        ("out_pix_short", variant(wide, out_pix=wide.out_wpp - 1), 0x12),
        ("out_pitch_short", variant(conv, out_pitch=conv.st_w * conv.out_pix - 1), 0x12),
        ("t_0", variant(conv, t=0), 0x13),
        ("t_odd", variant(conv, t=3), 0x13),
        ("tg_0", variant(conv, tg=0), 0x13),
        ("input_rows_193", variant(conv, in_h=200, kh=4, t=190,
                                   out_addr=0x800000), 0x13),
        ("stored_rows_196", variant(wide, in_h=100, t=98, out_addr=0x800000, out_pitch=16),
         0x13),
        ("fc_chunks_769", variant(fc, in_c=769 * 16, in_pitch=1538, in_addr=0x800000), 0x13),
        ("fc_out_wpp_193", variant(fc, out_c=193 * 8, out_pix=193, out_pitch=193), 0x13),
        ("slot_in_out", variant(conv, out_a=0), 0x14),
        ("slot_in_b", variant(conv, in_dbl=True, in_b=2), 0x14),
        ("slot_out_b", variant(conv, out_dbl=True, out_b=0), 0x14),
        ("overlap_one_word", variant(conv, out_addr=in_end - 8), 0x15),
        ("casin_first", variant(conv, casin=True), 0x16),
        ("casout_last", variant(conv, casout=True), 0x16),
        ("align_in", variant(conv, in_addr=conv.in_addr + 4), 0x17),
        ("align_weights", variant(conv, w_addr=conv.w_addr + 4), 0x17),
        ("align_out", variant(conv, out_addr=conv.out_addr + 4), 0x17),
        ("wgt_fit_4048", variant(make_layer(c, 8, 8, 112, 16, wgt16=True, tg=1), tg=2), 0x18),
        ("lowest_code_wins", variant(conv, t=3, w_addr=conv.w_addr + 4), 0x13),
    ]
    return [(name, [layer], 0, code) for name, layer, code in single]


@case("desc_errors")
def desc_errors():
    c = Case("desc_errors", 130)
    variants = error_variants(c)

    # Fail the second layer after the first one completes and stores
    def stored():
        return make_layer(c, 8, 8, 8, 8, t=8)

    producer = make_layer(c, 8, 8, 8, 8, t=8, casout=True)
    producer.out_addr = 0
    consumer = make_layer(c, 8, 8, 8, 8, t=8, casin=True, place_input=False)
    consumer.in_a, consumer.out_a = producer.out_a, 0
    bad_second = stored()
    variants += [
        ("bad_second_r3", [bad_second, variant(bad_second, kh=0)], 1, 0x11),
        ("casin_without_casout", [stored(), variant(consumer)], 1, 0x16),
        ("casout_without_casin", [producer, stored()], 1, 0x16),
        ("cascade_channels_differ", [producer, variant(consumer, in_c=16, out_c=8)], 1, 0x16),
    ]
    c.standard_start(axi_seed=c.seed)
    for phase, (name, layers, index, code) in enumerate(variants):
        job = c.add_job(layers, phase=phase)
        assert job["codes"][-1] == code and len(job["codes"]) == index + 1, \
            (name, job["codes"])
        c.line(f"# {name}: layer {index} fails with {code:#04x}")
        c.push(job)
        c.wait_irq(0x2, err_info=code | index << 8 | job["number"] << 24, budget=40000)
    c.finish()
    c.finish_script()
    return c


@case("desc_limits")
def desc_limits():
    c = Case("desc_limits", 131)
    sparse = dict(zero_fraction=0.6)

    # Use one-pixel-wide maps, which reach the slot limits with the fewest words
    layers = [
        make_layer(c, 200, 1, 8, 8, t=190, **sparse),
        make_layer(c, 96, 1, 8, 16, t=96, **sparse),
        make_layer(c, 4, 4, 112, 8, wgt16=True, tg=1, **sparse),
        make_layer(c, 9, 9, 8, 8, k=7, pad=3, **sparse),
    ]

    # Place the output right after the input and make the unused second slots equal
    joint = c.alloc(2 * 8 * 64)
    layers.append(make_layer(c, 8, 8, 8, 8, t=8, in_addr=joint, out_addr=joint + 8 * 64,
                             **sparse))
    assert min(layers[0].in_h, (layers[0].t - 1) + layers[0].kh) * layers[0].in_rw == 192
    assert layers[1].t * layers[1].out_rw == 192
    assert layers[2].group_words == 2024
    layers[4].in_b = layers[4].out_b = 1
    return single_job(c, layers)


@case("fc_limit_chunks", committed=False)
def fc_limit_chunks():
    c = Case("fc_limit_chunks", 132)
    layer = make_layer(c, 1, 1, 768 * 16, 8, op=OP_FC, zero_fraction=0.5)
    return single_job(c, [layer])


@case("fc_rows_stored")
def fc_rows_stored():
    c = Case("fc_rows_stored", 148)

    # A conv map of width 6 feeds two fully connected layers, the first with INT16 outputs
    # in several groups, so every store must see its one row counted before its release
    conv = make_layer(c, 6, 6, 8, 8, relu=True)
    vector = run_layer(conv, read_back(c, conv)).reshape(-1)
    first = make_layer(c, 1, 1, vector.size, 40, op=OP_FC, out16=True, inputs=vector,
                       place_input=False, in_addr=conv.out_addr)
    first.in_a, first.out_a = 1, 3
    hidden = chain_inputs(first, vector).reshape(-1)
    second = make_layer(c, 1, 1, hidden.size, 24, op=OP_FC, act16=True, inputs=hidden,
                        place_input=False, in_addr=first.out_addr)
    assert conv.out_w == 6 and first.out_w == 1 and first.out_wpp == 10
    return single_job(c, [conv, first, second])


@case("fc_eight_segments")
def fc_eight_segments():
    c = Case("fc_eight_segments", 133)

    # Stream 14,424 weight words, eight 16 KiB segments through the two slots
    layer = make_layer(c, 1, 1, 4800, 24, op=OP_FC, zero_fraction=0.5)
    assert -(-layer.ngroups * layer.group_words // 2048) == 8
    return single_job(c, [layer])


@case("fc_ignored_fields")
def fc_ignored_fields():
    c = Case("fc_ignored_fields", 150)

    # Fill T, TG and the second slots, which a fully connected layer ignores, so that each
    # job would fail BAD_TILE or SLOT_CLASH if they were read
    settings = [
        (25, 5, 1, 0, dict(t=0, tg=0, in_b=0, in_dbl=False, out_b=0, out_dbl=True)),
        (40, 10, 1, 0, dict(t=0, tg=0, in_b=1, in_dbl=True, out_b=0, out_dbl=False)),
        (33, 8, 1, 0, dict(t=0, tg=0, in_b=0, in_dbl=True, out_b=1, out_dbl=True)),
        (28, 6, 3, 2, dict(t=0x2B, tg=0xFF, in_b=3, in_dbl=True, out_b=2, out_dbl=True)),
        (37, 7, 2, 1, dict(t=0, tg=0x80, in_b=2, in_dbl=True, out_b=1, out_dbl=True)),
    ]
    jobs = []
    for phase, (in_c, out_c, in_a, out_a, fields) in enumerate(settings):
        layer = make_layer(c, 1, 1, in_c, out_c, op=OP_FC, relu=bool(phase & 1))
        layer.in_a, layer.out_a = in_a, out_a
        for key, value in fields.items():
            setattr(layer, key, value)
        jobs.append(c.add_job([layer], phase=phase))
    ltile = [job["layers"][0].words32()[3] for job in jobs]
    assert ltile[:3] == [0x10010000, 0x00150000, 0x14110000], [f"{w:08x}" for w in ltile]
    c.finish()

    c.standard_start(axi_seed=c.seed)
    for job, word in zip(jobs, ltile):
        c.line(f"# LTILE {word:08x}")
        c.push(job)
        c.wait_irq(0x1, err_info=0)
    c.finish_script()
    return c


@case("fc_casout_pair")
def fc_casout_pair():
    c = Case("fc_casout_pair", 151)

    # Keep a fully connected output on chip for a 1x1 convolution, with OUT_DBL set, which
    # the fully connected layer ignores
    first = make_layer(c, 1, 1, 36, 12, op=OP_FC, casout=True, relu=True)
    first.in_a, first.out_a = 1, 2
    first.out_b, first.out_dbl = 3, True
    vector = chain_inputs(first, read_back(c, first))
    second = make_layer(c, 1, 1, 12, 16, k=1, pad=0, inputs=vector, place_input=False,
                        casin=True)
    second.in_a, second.out_a = first.out_a, 0
    job = c.add_job([first, second])
    c.finish()
    c.standard_start(axi_seed=c.seed)
    c.push(job)
    c.wait_irq(0x1, err_info=0)
    c.finish_script()
    return c


# Errors, aborts and resets in traffic

def traffic_layer(c, **options):
    return make_layer(c, 12, 12, 8, 8, t=4, relu=True, **options)


@case("rd_err_prefetch_r3")
def rd_err_prefetch_r3():
    c = Case("rd_err_prefetch_r3", 140)
    first = traffic_layer(c)
    second = make_layer(c, 8, 8, 8, 8)
    failing = c.add_job([first, second], axi_error=(1, 0x01), phase=0)
    fresh = make_layer(c, 8, 8, 8, 8)
    job = c.add_job([fresh], phase=1)
    c.finish()
    weights_end = second.w_addr + 8 * second.ngroups * second.group_words
    c.standard_start(axi_seed=c.seed)
    c.line(f"rd_err {second.w_addr:x} {weights_end:x}")
    c.push(failing)
    c.wait_irq(0x2, err_info=0x01 | 1 << 8 | failing["number"] << 24)
    c.line("clear_err")
    c.push(job)
    c.wait_irq(0x1)
    c.finish_script(jobs_done=1)
    return c


@case("double_error_s4")
def double_error_s4():
    c = Case("double_error_s4", 143)
    stored = traffic_layer(c)
    failing = c.add_job([stored], partial=True)
    bad = variant(make_layer(c, 8, 8, 8, 8), kh=0)
    discarded = c.add_job([bad], run=False)
    fresh = make_layer(c, 8, 8, 8, 8)
    job = c.add_job([fresh], phase=1)
    c.finish()

    # Fail the last store of the first job after the look-ahead check of the next job failed
    y_lo, _ = stored.row_tiles[-1]
    lo = stored.out_addr + 8 * y_lo * stored.out_pitch
    hi = stored.out_addr + 8 * stored.st_h * stored.out_pitch
    c.standard_start(axi_seed=c.seed)
    c.line(f"wr_err {lo:x} {hi:x}")
    c.push(failing)
    c.push(discarded)
    c.wait_irq(0x2, err_info=0x02 | failing["number"] << 24)
    c.line("clear_err")
    c.push(job)
    c.wait_irq(0x1)
    c.finish_script(jobs_done=1)
    return c


@case("abort_random_r2")
def abort_random_r2():
    c = Case("abort_random_r2", 141)
    rounds = []
    for phase in range(4):
        victim = traffic_layer(c)
        inputs = read_back(c, victim)
        predicted = predict_job_total([victim], [inputs])
        victim_job = c.add_job([victim], partial=True)
        fresh = traffic_layer(c)
        fresh_job = c.add_job([fresh], phase=phase)
        delay = int(c.rng.integers(20, int(0.9 * predicted)))
        rounds.append((victim_job, fresh_job, delay))
    c.finish()
    c.standard_start(axi_seed=c.seed)
    for victim_job, fresh_job, delay in rounds:
        c.line(f"# abort after {delay} cycles")
        c.push(victim_job)
        c.line(f"cycles {delay}")
        c.line(f"apb_wr {REG_CTRL:03x} {CTRL_RUN | 0x2:x}")
        c.line("wait_irq 20000")
        c.line(f"apb_rd {REG_IRQ_STATUS:03x} 4 e")
        c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")
        c.push(fresh_job)
        c.wait_irq(0x1)
    c.finish_script(jobs_done=len(rounds))
    return c


@case("axi_err_random_r2")
def axi_err_random_r2():
    c = Case("axi_err_random_r2", 142)
    rounds = []
    targets = ("descriptor", "input", "output", "weights", "input", "output")
    for phase, target in enumerate(targets):
        victim = traffic_layer(c)
        victim_job = c.add_job([victim], partial=True)
        tile = int(c.rng.integers(0, len(victim.row_tiles)))
        y_lo, _ = victim.row_tiles[tile]
        if target == "descriptor":
            lo, hi = victim_job["desc_addr"], victim_job["desc_addr"] + 32
        elif target == "weights":
            lo = victim.w_addr
            hi = lo + 8 * victim.ngroups * victim.group_words
        elif target == "input":
            lo = victim.in_addr + 8 * max(0, y_lo - 1) * victim.in_pitch
            hi = lo + 8 * victim.in_pitch
        else:
            lo = victim.out_addr + 8 * y_lo * victim.out_pitch
            hi = lo + 8 * victim.out_pitch
        command, code = ("wr_err", 0x02) if target == "output" else ("rd_err", 0x01)
        fresh_job = c.add_job([traffic_layer(c)], phase=phase)
        label = f"{target} of row tile {tile}" if target in ("input", "output") else target
        rounds.append((victim_job, fresh_job, command, lo, hi, code, label))
    c.finish()
    c.standard_start(axi_seed=c.seed)
    for victim_job, fresh_job, command, lo, hi, code, label in rounds:
        c.line(f"# {command} on the {label}")
        c.line(f"{command} {lo:x} {hi:x}")
        c.push(victim_job)
        c.wait_irq(0x2, err_info=code | victim_job["number"] << 24, budget=60000)
        c.line("clear_err")
        c.push(fresh_job)
        c.wait_irq(0x1)
    c.finish_script(jobs_done=len(rounds))
    return c


@case("record_error_in_flight")
def record_error_in_flight():
    c = Case("record_error_in_flight", 147)

    # Job 0 stores a long layer and job 1 a short one, so the record of job 1 is addressed
    # before the error response to the record of job 0 comes back
    first = make_layer(c, 8, 8, 16, 16, t=8, relu=True)
    second = make_layer(c, 2, 2, 8, 8, k=1, pad=0)
    second.in_a, second.in_b, second.out_a, second.out_b = 1, 0, 3, 2
    failing = c.add_job([first])
    later = c.add_job([second])
    c.finish()

    # Both layers compute and store, but no job completes. The testbench checks the record
    # of job 1 against the model if its address went out before the error response, and
    # otherwise checks that it is not written.
    c.jobs_done = 0
    c.completed = []
    c.err_info = 0x02 | failing["number"] << 24
    c.later_records.append(later["records"][0])
    c.standard_start(axi_seed=c.seed)
    c.line(f"wr_err {failing['desc_addr'] + 32:x} {failing['desc_addr'] + 64:x}")
    c.push(failing)
    c.push(later)
    c.wait_irq(0x2, err_info=c.err_info)
    c.finish_script(jobs_done=0)
    return c


# Issue stop after an error response, with slow write responses and no backpressure

STOP_LATENCIES = Latencies(axi_latency=2, ready_rate=1.0)
STOP_WRITE_DELAY = 150


def slow_write_start(c, delay):
    """Start a script whose write responses come delay cycles after the last beat."""
    c.total_tolerance = None
    c.notes.append(f"write responses come {delay} cycles after the last beat, outside the "
                   "cycle model, so TOTAL is reported only")
    c.standard_start(axi_seed=c.seed, latency=c.lat.axi_latency, ready=100)
    c.line(f"wr_resp {delay}")


def stop_pair(c, rows=12, width=8):
    """Return two double-buffered 3x3 layers, the second reading the first's output."""
    first = make_layer(c, rows, width, 8, 8, k=3, pad=1, t=2, tg=1)
    second, _ = next_layer(c, first, read_back(c, first), 8, k=3, pad=1, t=2, tg=1)
    second.in_a, second.in_b, second.out_a, second.out_b = 2, 3, 0, 1
    assert first.in_dbl and first.out_dbl and second.in_dbl and second.out_dbl
    return first, second


def stop_case(c, job, command, addr, code, index):
    c.finish()
    slow_write_start(c, STOP_WRITE_DELAY)
    c.line(f"{command} {addr:x}")
    c.push(job)
    c.wait_irq(0x2, err_info=code | index << 8 | job["number"] << 24)
    c.finish_script(jobs_done=0)
    return c


@case("rd_err_weights_stop")
def rd_err_weights_stop():
    c = Case("rd_err_weights_stop", 150, STOP_LATENCIES)

    # Fail the first weight burst of layer 1, loaded ahead while layer 0 still stores
    first, second = stop_pair(c)
    job = c.add_job([first, second], axi_error=(1, 0x01))
    return stop_case(c, job, "rd_err_burst", second.w_addr, 0x01, 1)


@case("wr_err_store_stop")
def wr_err_store_stop():
    c = Case("wr_err_store_stop", 151, STOP_LATENCIES)

    # Fail the first store burst of layer 1 while its later row tiles are still to be stored
    first, second = stop_pair(c)
    job = c.add_job([first, second], axi_error=(1, 0x02))
    assert len(second.row_tiles) == 6
    return stop_case(c, job, "wr_err_burst", second.out_addr, 0x02, 1)


@case("rd_err_store_stop")
def rd_err_store_stop():
    c = Case("rd_err_store_stop", 152, STOP_LATENCIES)

    # Fail the load of row tile 2 of layer 1 at its last input row, which no earlier tile
    # reads, while the store of row tile 0 waits for its rows
    first, second = stop_pair(c)
    job = c.add_job([first, second], axi_error=(1, 0x01))
    y_lo, _ = second.row_tiles[2]
    row = y_lo + second.t
    assert row < second.in_h
    return stop_case(c, job, "rd_err_burst", second.in_addr + 8 * row * second.in_pitch, 0x01, 1)


# Layers in flight behind slow status record responses

INFLIGHT_LATENCIES = Latencies(axi_latency=2, ready_rate=1.0)
INFLIGHT_WRITE_DELAY = 1200
HANG_WRITE_DELAY = 820
LAYER_WINDOW = 8
RECORD_OFFSET = 0x20
RECORD_BEATS = 4
RESP_DECERR = 3


def inflight_chain(c, count):
    """Return 1x1 INT8 layers on a 2x2x8 map, cascaded through slots 1 and 2."""
    layer = make_layer(c, 2, 2, 8, 8, k=1, pad=0, t=2, tg=1, dbl=False, casout=True)
    layer.in_a, layer.out_a = 0, 1
    layers = [layer]
    inputs = read_back(c, layer)
    for index in range(1, count):
        inputs = chain_inputs(layer, inputs)
        layer = make_layer(c, 2, 2, 8, 8, k=1, pad=0, t=2, tg=1, dbl=False, inputs=inputs,
                           place_input=False, casin=True, casout=index + 1 < count)
        layer.in_a, layer.out_a = layers[-1].out_a, 2 if index & 1 else 1
        layers.append(layer)
    return layers


def shaped_chain(c, height, width, channels, shapes):
    """Return cascaded layers that start from a map in memory and change its shape.

    Each shape is (op, kernel, stride, filters, options). The layers alternate their output
    between slots 1 and 2, and only the last one stores its map.
    """
    inputs = random_values(c.rng, (height, width, channels), False)
    layers = []
    act16 = False
    for index, (op, k, stride, filters, options) in enumerate(shapes):
        last = index + 1 == len(shapes)
        layer = make_layer(c, height, width, channels, filters, op=op, k=k, stride=stride,
                           act16=act16, inputs=inputs, place_input=index == 0, dbl=False,
                           casin=index > 0, casout=not last, **options)
        layer.t = layer.out_h + (layer.out_h & 1)
        layer.in_a = layers[-1].out_a if layers else 0
        layer.out_a = 2 if index & 1 else 1
        layers.append(layer)
        inputs = chain_inputs(layer, inputs)
        height, width, channels = inputs.shape
        act16 = layer.out16
    return layers


def drop_writes(c, layer):
    """Remove the expected output words of a layer that must never be fetched."""
    lo = layer.out_addr >> 3
    hi = lo + layer.st_h * layer.out_pitch
    dropped = [word for word in c.writes if lo <= word < hi]
    for word in dropped:
        del c.writes[word]
    return len(dropped)


def record_times(c, job):
    """Return the model's status record address cycle of every layer of a job run alone."""
    jobs = [{"desc_addr": job["desc_addr"], "layers": job["layers"],
             "schedules": job["schedules"]}]
    results = JobModel(jobs, c.lat).run()
    return [r.completion + (c.lat.cascade_status if layer.casout else c.lat.status_address)
            for layer, r in zip(job["layers"], results)]


def inflight_fail(c, job, index):
    """Expect layer index of a job to fail on its record, with no later job completing."""
    c.completed = [done for done in c.completed if done is not job]
    c.jobs_done = len(c.completed)
    c.err_info = 0x02 | index << 8 | job["number"] << 24
    c.later_records += job["records"][index + 1:]


def check_records(c, job, written):
    """Check the STEPS word of every record after the failing layer, written or still 0."""
    mask = 0xFFFFFFFF00000000
    for index, record in enumerate(job["records"]):
        if index in written:
            c.line(f"mem_rd {job['desc_addr'] + 64 * index + 0x30:x} "
                   f"{record['steps'] << 32:x} {mask:x}")
        elif index > max(written):
            c.line(f"mem_rd {job['desc_addr'] + 64 * index + 0x30:x} 0 {mask:x}")


@case("inflight_err_12")
def inflight_err_12():
    c = Case("inflight_err_12", 153, INFLIGHT_LATENCIES)

    # Records of layers 0 to 6 wait for their responses. Layer 7's check needs the
    # descriptor of layer 8, which waits for the OKAY response to layer 0's record.
    layers = inflight_chain(c, 12)
    job = c.add_job(layers)
    c.finish()
    inflight_fail(c, job, 0)
    assert drop_writes(c, layers[-1]) == 4

    slow_write_start(c, INFLIGHT_WRITE_DELAY)
    c.line(f"wr_err_burst {job['desc_addr'] + RECORD_OFFSET:x}")
    c.push(job)
    c.wait_irq(0x2, err_info=c.err_info)
    c.line("# records of layers 1 to 6 written, none of layers 7 to 11")
    check_records(c, job, range(1, LAYER_WINDOW - 1))
    c.finish_script(jobs_done=0)
    return c


@case("inflight_ok_12")
def inflight_ok_12():
    c = Case("inflight_ok_12", 154, INFLIGHT_LATENCIES)

    # Check that the window binds. Without it the model addresses the record of layer 7,
    # whose check needs the descriptor of layer 8, before the response to that of layer 0.
    layers = inflight_chain(c, 12)
    job = c.add_job(layers)
    c.finish()
    records = record_times(c, job)
    assert records[LAYER_WINDOW - 1] < records[0] + RECORD_BEATS + INFLIGHT_WRITE_DELAY
    slow_write_start(c, INFLIGHT_WRITE_DELAY)
    c.push(job)
    c.wait_irq(0x1, err_info=0)
    c.finish_script(jobs_done=1)
    return c


HANG_SHAPES = [
    (OP_CONV, 1, 1, 8, {}),
    (OP_DWCONV, 1, 1, 8, {"relu": True}),
    (OP_CONV, 1, 1, 16, {}),
    (OP_CONV, 1, 1, 8, {"out16": True}),
    (OP_CONV, 1, 1, 8, {"relu": True}),
    (OP_CONV, 1, 2, 8, {}),
    (OP_CONV, 3, 1, 16, {}),
    (OP_DWCONV, 1, 1, 16, {}),
    (OP_CONV, 1, 1, 8, {"out16": True}),
    (OP_CONV, 3, 1, 8, {}),
    (OP_CONV, 1, 1, 8, {"relu": True}),
    (OP_CONV, 1, 1, 8, {"relu": True}),
    (OP_CONV, 1, 1, 16, {}),
    (OP_CONV, 1, 1, 8, {}),
]


@case("inflight_err_hang")
def inflight_err_hang():
    c = Case("inflight_err_hang", 155, INFLIGHT_LATENCIES)

    # Run three short jobs, then queue the 14-layer job and one more behind it
    first = make_layer(c, 6, 6, 8, 8, t=6)
    second = make_layer(c, 4, 4, 8, 8, k=1, pad=0)
    third, _ = next_layer(c, second, read_back(c, second), 8, k=1, pad=0)
    third.in_a, third.in_b, third.out_a, third.out_b = 1, 0, 3, 2
    earlier = [c.add_job([first]), c.add_job([second, third]), c.add_job(inflight_chain(c, 3))]
    layers = shaped_chain(c, 2, 3, 8, HANG_SHAPES)
    failing = c.add_job(layers)
    later = c.add_job([make_layer(c, 4, 4, 8, 8, k=1, pad=0)], run=False)
    c.finish()
    inflight_fail(c, failing, 2)
    assert drop_writes(c, layers[-1]) > 0
    assert c.jobs_done == len(earlier)

    slow_write_start(c, HANG_WRITE_DELAY)
    for job in earlier:
        c.push(job)
        c.wait_irq(0x1, err_info=0)

    # Interrupt on ERROR only, so that a lost error runs into the time limit
    c.line(f"apb_wr {REG_IRQ_ENABLE:03x} 2")
    c.line(f"wr_err_burst {failing['desc_addr'] + 2 * 64 + RECORD_OFFSET:x} {RESP_DECERR:x}")
    c.push(failing)
    c.push(later)
    c.wait_irq(0x2, err_info=c.err_info, budget=200000)
    c.line(f"apb_rd {REG_STATUS:03x} 0 77")
    c.finish_script()
    return c


@case("peek_err_cascade")
def peek_err_cascade():
    c = Case("peek_err_cascade", 156)

    # Fail the descriptor of layer 1, which layer 0 reads ahead for its own check. Every
    # layer has stride 1, so layer 0 has the same layout whether or not that read succeeds.
    layers = inflight_chain(c, 4)
    failing = c.add_job(layers, axi_error=(1, 0x01))
    error = c.err_info
    assert failing["codes"] == [0, 0x01] and error >> 8 & 0xFF == 1
    fresh = c.add_job(inflight_chain(c, 4), phase=1)
    c.finish()
    desc = failing["desc_addr"] + 64

    c.standard_start(axi_seed=c.seed)
    c.line(f"rd_err {desc:x} {desc + 32:x}")
    c.push(failing)
    c.wait_irq(0x2, err_info=error)
    c.line(f"apb_rd {REG_STATUS:03x} 0 77")
    c.line("clear_err")

    # Run the same chain on the same slots after the drain
    c.push(fresh)
    c.wait_irq(0x1)
    c.finish_script()
    return c


CHECK_ERR_WRITE_DELAY = 200


@case("casin_check_err")
def casin_check_err():
    c = Case("casin_check_err", 157, INFLIGHT_LATENCIES)

    # Move the weights of the CASIN layer off the 8-byte grid, so its own check fails
    producer, consumer = inflight_chain(c, 2)
    misaligned = variant(consumer, w_addr=consumer.w_addr + 4)
    failing = c.add_job([producer, misaligned])
    error = c.err_info
    assert failing["codes"] == [0, 0x17] and error == 0x17 | 1 << 8 | failing["number"] << 24
    assert c.jobs_done == 0
    fresh = c.add_job(inflight_chain(c, 2), phase=1)
    c.finish()

    # Run the failing job with PWR_EN set, which CTRL_RUN includes
    slow_write_start(c, CHECK_ERR_WRITE_DELAY)
    c.push(failing)
    c.wait_irq(0x2, err_info=error)
    c.line(f"apb_rd {REG_STATUS:03x} 0 77")
    c.line(f"apb_rd {REG_JOBS_DONE:03x} 0 ffffffff")

    # Run a correct chain on the same slots once ERROR is cleared. ERR_INFO keeps the error.
    c.push(fresh)
    c.wait_irq(0x1, err_info=error)
    c.finish_script(jobs_done=1)
    return c


@case("push_refused")
def push_refused():
    c = Case("push_refused", 143)

    # Queue four jobs while disabled and refuse a fifth
    queued = [c.add_job([make_layer(c, 8, 8, 8, 8)], phase=0) for _ in range(4)]
    refused = c.add_job([make_layer(c, 8, 8, 8, 8)], accepted=False)

    # Abort in traffic and push during the drain or while ABORT is pending
    victim = c.add_job([traffic_layer(c)], partial=True)
    during_drain = c.add_job([make_layer(c, 8, 8, 8, 8)], accepted=False)

    # Fail a job, push before ERROR is cleared, then push again
    bad = make_layer(c, 8, 8, 8, 8)
    bad_job = c.add_job([variant(bad, t=3)], place_weights=False)
    retry_layer = make_layer(c, 8, 8, 8, 8)
    retry_refused = c.add_job([retry_layer], accepted=False)
    retry = c.add_job([retry_layer], desc_addr=retry_refused["desc_addr"], phase=1)
    c.finish()

    c.standard_start(axi_seed=c.seed)
    c.line(f"apb_wr {REG_CTRL:03x} 100")
    for job in queued:
        c.push(job)
    c.line(f"apb_rd {REG_STATUS:03x} 41 77")
    c.push(refused)
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 8 f")
    c.line(f"apb_rd {REG_STATUS:03x} 41 77")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} 8")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 0 f")
    c.line(f"push {refused['desc_addr']:x} 0")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 8 f")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} 8")
    c.line(f"apb_wr {REG_CTRL:03x} {CTRL_RUN:x}")
    c.line("wait_idle 200000")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 1 f")
    c.line(f"apb_rd {REG_JOBS_DONE:03x} 4 ffffffff")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")

    c.push(victim)
    c.line("cycles 300")
    c.line(f"apb_wr {REG_CTRL:03x} {CTRL_RUN | 0x2:x}")
    c.push(during_drain)
    c.line("wait_idle 20000")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} c e")
    c.line(f"apb_rd {REG_STATUS:03x} 4 77")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")

    c.push(bad_job)
    c.wait_irq(0x2, err_info=0x13 | bad_job["number"] << 24)
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} 0")
    c.push(bad_job)
    c.line("wait_irq 20000")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 2 2")
    c.line(f"apb_rd {REG_STATUS:03x} 4 77")
    c.push(retry_refused)
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} a e")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")
    c.line(f"apb_rd {REG_STATUS:03x} 0 77")
    c.push(retry)
    c.wait_irq(0x1)
    c.finish_script(jobs_done=5)
    return c


@case("push_at_start")
def push_at_start():
    c = Case("push_at_start", 146)

    # The pushes follow the sweep rather than the cycle model, so TOTAL is reported only
    c.total_tolerance = None

    # Each round runs job A, queues job B and pushes job C near the cycle in which B starts.
    # The sweep runs twice because the memory's random ready moves the start by a cycle.
    delays = list(range(24)) * 2
    rounds = []
    for phase, delay in enumerate(delays):
        jobs = []
        for index in range(3):
            layer = make_layer(c, 4, 4, 8, 8, k=1, pad=0, relu=True)
            layer.in_a, layer.out_a = index & 1, 2 + (index & 1)
            job = c.add_job([layer], phase=phase, push_time=6 * index)
            jobs.append(job)
        rounds.append((jobs, delay))
    c.finish()

    # B leaves the queue a fixed time after the last beat of A's descriptor, so the push of
    # C is timed from that beat and swept over the delays
    c.standard_start(axi_seed=c.seed)
    for (first, second, third), delay in rounds:
        c.line(f"# push C {delay} cycles after the last beat of the descriptor of A")
        c.push(first)
        c.push(second)
        c.line(f"apb_wr {REG_JOB_ADDR:03x} {third['desc_addr']:x}")
        c.line(f"wait_read {first['desc_addr']:x} {delay}")
        c.line(f"apb_wr {REG_JOB_PUSH:03x} 1")
        c.line("wait_idle 20000")
        c.line(f"apb_rd {REG_IRQ_STATUS:03x} 1 f")
        c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")
    c.finish_script()
    return c


@case("reset_mid_layer")
def reset_mid_layer():
    c = Case("reset_mid_layer", 144)
    victim = traffic_layer(c)
    predicted = predict_job_total([victim], [read_back(c, victim)])
    victim_job = c.add_job([victim], partial=True)
    c.reset_counters()
    fresh_job = c.add_job([traffic_layer(c)], phase=1)
    c.finish()
    delay = int(c.rng.integers(100, int(0.8 * predicted)))
    c.standard_start(axi_seed=c.seed)
    c.push(victim_job)
    c.line(f"cycles {delay}")
    c.line("reset 7")
    c.line(f"apb_at_reset {REG_STATUS:03x} 0 77")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 0 f")
    c.line(f"apb_rd {REG_JOBS_DONE:03x} 0 ffffffff")
    c.line(f"apb_rd {REG_ERR_INFO:03x} 0 ffffffff")
    c.line(f"apb_rd {REG_CTRL:03x} 100 ffffffff")
    c.line(f"apb_wr {REG_IRQ_ENABLE:03x} f")
    c.line(f"apb_wr {REG_CTRL:03x} {CTRL_RUN:x}")
    c.push(fresh_job)
    c.wait_irq(0x1)
    c.finish_script(jobs_done=1)
    return c


@case("apb_after_reset")
def apb_after_reset():
    c = Case("apb_after_reset", 145)
    job = c.add_job([make_layer(c, 8, 8, 8, 8)])
    c.finish()
    c.line(f"axi 40 80 {c.seed}")
    c.line("mem mem.hex")
    c.line("apb_at_reset 000 57464e50 ffffffff")
    for offset, value in ((0x004, 0x00010000), (0x008, 0x100), (0x00C, 0), (0x010, 0),
                          (0x014, 0), (0x018, 0), (0x020, 0), (0x024, 0), (0x030, 0x0804),
                          (0x034, 0x20300400), (0x038, 0x24481088)):
        c.line(f"apb_rd {offset:03x} {value:x} ffffffff")
    c.line(f"apb_wr {REG_IRQ_ENABLE:03x} f")
    c.line(f"apb_wr {REG_CTRL:03x} {CTRL_RUN:x}")
    c.push(job)
    c.wait_irq(0x1)
    c.finish_script()
    return c



@case("apb_held_reset")
def apb_held_reset():
    c = Case("apb_held_reset", 152)
    job = c.add_job([make_layer(c, 8, 8, 8, 8)])
    c.finish()

    # Hold a read, whose PWDATA moves in every cycle, and then a write over a reset release
    c.line(f"axi 40 80 {c.seed}")
    c.line("mem mem.hex")
    c.line(f"apb_held_rd {REG_ID:03x} 57464e50 ffffffff")
    c.line(f"apb_held_wr {REG_JOB_ADDR:03x} a5c3f0ff")
    c.line(f"apb_rd {REG_JOB_ADDR:03x} a5c3f0c0 ffffffff")
    c.line(f"apb_held_rd {REG_JOB_ADDR:03x} 0 ffffffff")
    c.line(f"apb_held_wr {REG_IRQ_ENABLE:03x} f")
    c.line(f"apb_rd {REG_IRQ_ENABLE:03x} f ffffffff")

    # Run a job after the held accesses
    c.line(f"apb_wr {REG_CTRL:03x} {CTRL_RUN:x}")
    c.push(job)
    c.wait_irq(0x1)
    c.finish_script()
    return c


@case("gesture_net")
def gesture_net_case():
    from gesture_net import gesture_case
    return gesture_case()


@case("gesture_stream")
def gesture_stream():
    from gesture_net import gesture_stream_case
    return gesture_stream_case()


def main():
    parser = argparse.ArgumentParser(description="Generate Wilberforce-NPU test cases")
    parser.add_argument("--out", default=None, help="folder for generated cases")
    parser.add_argument("--committed", action="store_true",
                        help="write only the small committed cases")
    parser.add_argument("--report", action="store_true",
                        help="print the predicted status of every layer")
    parser.add_argument("names", nargs="*", help="cases to generate (default all)")
    args = parser.parse_args()
    here = os.path.dirname(os.path.abspath(__file__))
    default = os.path.join(here, "..", "tests", "cases")
    names = args.names or sorted(CASES)
    for name in names:
        if name not in CASES:
            parser.error(f"unknown case {name}")
        function, committed = CASES[name]
        if args.committed and not committed:
            continue
        root = args.out or (default if committed else None)
        if root is None:
            print(f"skip {name}: generated cases need --out")
            continue
        c = function()
        path = c.write(root)
        total = sum(r["total"] for r in c.layer_records)
        print(f"{name}: {len(c.layer_records)} layers, {len(c.writes)} output words, "
              f"predicted {total} cycles -> {os.path.relpath(path)}")
        if args.report:
            for r in c.layer_records:
                share = 100.0 * r["dma_wait"] / max(r["total"], 1)
                print(f"  {r['job']}.{r['layer']} {r['shape']:36} STEPS {r['steps']:6} "
                      f"STEPPING {r['stepping']:7} TOTAL {r['total']:7} "
                      f"DMA_WAIT {r['dma_wait']:6} ({share:4.1f}%) POST_WAIT {r['post_wait']:5} "
                      f"speedup estimate {r['speedup_estimate']:.2f} measured "
                      f"{r['speedup_measured']:.2f} lanes {100 * r['lane_utilization']:.1f}%")


if __name__ == "__main__":
    main()
