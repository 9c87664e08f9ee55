#!/usr/bin/env python3
# Gesture network against onnxruntime

import argparse
import os
import sys

import numpy as np

# Keep the source tree free of bytecode caches
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wf_layer import OP_CONV, OP_DWCONV, OP_FC, Layer, layer_acc, run_layer  # noqa: E402

SEED = 2024
INPUT_SIZE = 32
INPUT_CHANNELS = 2
CLASSES = 8
STREAM_FRAMES = 4

# Layer list: op, kernel, stride, pad, out channels, relu, pool
TOPOLOGY = [
    ("conv1", OP_CONV, 3, 1, 1, 8, True, True),
    ("conv2", OP_CONV, 3, 1, 1, 16, True, True),
    ("dw3", OP_DWCONV, 3, 2, 1, 16, True, False),
    ("pw4", OP_CONV, 1, 1, 0, 32, True, False),
    ("fc5", OP_FC, 1, 1, 0, CLASSES, False, False),
]


def f32(value):
    return np.float32(value)


def build_network(seed=SEED):
    """Return (input map [H, W, C], layers, ONNX quantization parameters)."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-128, 128, size=(INPUT_SIZE, INPUT_SIZE, INPUT_CHANNELS), dtype=np.int64)
    x[rng.random(x.shape) < 0.4] = 0
    x_scale = f32(1.0 / 64)
    layers, quant = [], []
    current = x
    for name, op, k, stride, pad, out_c, relu, pool in TOPOLOGY:
        h, w, in_c = current.shape
        if op == OP_FC:
            in_c, h, w = h * w * in_c, 1, 1
        layer = Layer(op=op, kh=k, kw=k, stride2=stride == 2, padt=pad, padb=pad, padl=pad,
                      padr=pad, in_w=w, in_h=h, in_c=in_c, out_c=out_c, relu=relu, pool=pool)
        if op == OP_DWCONV:
            weights = rng.integers(-128, 128, size=(out_c, k, k))
        elif op == OP_FC:
            weights = rng.integers(-128, 128, size=(out_c, in_c))
        else:
            weights = rng.integers(-128, 128, size=(out_c, k, k, in_c))
        weights[rng.random(weights.shape) < 0.3] = 0
        layer.weights = weights.astype(np.int64)

        # Calibrate the output scale on this input
        source = current.reshape(1, 1, -1) if op == OP_FC else current
        acc = layer_acc(layer, source).reshape(-1, out_c).astype(np.float64)
        level = max(np.percentile(np.abs(acc), 99), 1.0)
        w_scale = rng.uniform(0.005, 0.02, size=out_c).astype(np.float32)
        effective = 127 * 1.2 / level
        y_scale = f32(float(x_scale) * float(w_scale.mean()) / effective)
        layer.scale = np.array([f32(f32(x_scale * w_scale[c]) / y_scale) for c in range(out_c)],
                               dtype=np.float32)
        layer.bias = rng.integers(-int(level) // 4 - 1, int(level) // 4 + 1, size=out_c)
        quant.append({"name": name, "x_scale": x_scale, "w_scale": w_scale, "y_scale": y_scale})
        layers.append(layer)
        current = run_layer(layer, source)
        x_scale = y_scale
    return x, layers, quant


def onnx_model(layers, quant, input_shape=(INPUT_SIZE, INPUT_SIZE, INPUT_CHANNELS)):
    """Build the quantized network with every layer output exposed."""
    from onnx import TensorProto, helper, numpy_helper

    nodes, inits, outputs = [], [], []

    def const(name, array):
        inits.append(numpy_helper.from_array(np.asarray(array), name))
        return name

    zero = const("zp", np.array(0, dtype=np.int8))
    nodes.append(helper.make_node("Transpose", ["input"], ["x0"], perm=[0, 3, 1, 2]))
    current = "x0"
    for index, (layer, q) in enumerate(zip(layers, quant)):
        name = q["name"]
        x_scale = const(f"{name}_xs", np.array(q["x_scale"], dtype=np.float32))
        y_scale = const(f"{name}_ys", np.array(q["y_scale"], dtype=np.float32))
        w_scale = const(f"{name}_ws", q["w_scale"].astype(np.float32))
        w_zero = const(f"{name}_wzp", np.zeros(layer.out_c, dtype=np.int8))
        bias = const(f"{name}_b", layer.bias.astype(np.int32))
        attrs = {}
        if layer.op == OP_FC:
            # Flatten in HWC order, as the map lies in SoC memory
            nodes.append(helper.make_node("Transpose", [current], [f"{name}_hwc"],
                                          perm=[0, 2, 3, 1]))
            shape = const(f"{name}_shape", np.array([1, layer.in_c, 1, 1], dtype=np.int64))
            nodes.append(helper.make_node("Reshape", [f"{name}_hwc", shape], [f"{name}_vec"]))
            current = f"{name}_vec"
            weights = layer.weights.reshape(layer.out_c, layer.in_c, 1, 1)
        elif layer.op == OP_DWCONV:
            weights = layer.weights.reshape(layer.out_c, 1, layer.kh, layer.kw)
            attrs["group"] = layer.out_c
        else:
            weights = np.transpose(layer.weights, (0, 3, 1, 2))
        w_name = const(f"{name}_w", weights.astype(np.int8))
        attrs.update(kernel_shape=[layer.kh, layer.kw], strides=[layer.stride] * 2,
                     pads=[layer.padt, layer.padl, layer.padb, layer.padr])
        out = f"{name}_conv"
        nodes.append(helper.make_node("QLinearConv", [current, x_scale, zero, w_name, w_scale,
                                                      w_zero, y_scale, zero, bias], [out], **attrs))
        if layer.relu:
            nodes.append(helper.make_node("Relu", [out], [f"{name}_relu"]))
            out = f"{name}_relu"
        if layer.pool:
            nodes.append(helper.make_node("MaxPool", [out], [f"{name}_pool"],
                                          kernel_shape=[2, 2], strides=[2, 2]))
            out = f"{name}_pool"
        outputs.append(helper.make_tensor_value_info(out, TensorProto.INT8, None))
        current = out
    graph = helper.make_graph(
        nodes, "wf_gesture",
        [helper.make_tensor_value_info("input", TensorProto.INT8, [1] + list(input_shape))],
        outputs, inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    model.ir_version = 8
    return model


def run_onnx(layers, quant, x):
    import onnxruntime

    model = onnx_model(layers, quant)
    options = onnxruntime.SessionOptions()
    options.graph_optimization_level = onnxruntime.GraphOptimizationLevel.ORT_DISABLE_ALL
    session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                           providers=["CPUExecutionProvider"])
    results = session.run(None, {"input": x[None].astype(np.int8)})
    maps = []
    for layer, result in zip(layers, results):
        maps.append(np.transpose(result[0], (1, 2, 0)).astype(np.int64))
    return maps


def run_model(layers, x):
    maps = []
    current = x
    for layer in layers:
        source = current.reshape(1, 1, -1) if layer.op == OP_FC else current
        current = run_layer(layer, source)
        maps.append(current)
    return maps


def stream_frames(first, count=STREAM_FRAMES, seed=SEED):
    """Return the frames of a stream: the calibration input, then fresh maps like it."""
    rng = np.random.default_rng(seed + 100)
    frames = [first]
    for _ in range(count - 1):
        x = rng.integers(-128, 128, size=first.shape, dtype=np.int64)
        x[rng.random(x.shape) < 0.4] = 0
        frames.append(x)
    return frames


def compare(verbose=True, frames=STREAM_FRAMES):
    """Return the number of layers whose model output differs from onnxruntime."""
    x, layers, quant = build_network()
    failed = 0
    for number, frame in enumerate(stream_frames(x, frames)):
        if verbose:
            print(f"  frame {number}")
        reference = run_onnx(layers, quant, frame)
        ours = run_model(layers, frame)
        for q, layer, a, b in zip(quant, layers, reference, ours):
            same = a.shape == b.shape and np.array_equal(a, b)
            diff = int(np.count_nonzero(a != b)) if a.shape == b.shape else -1
            zeros = float(np.mean(b == 0))
            saturated = float(np.mean(np.abs(b) >= 127))
            if verbose:
                print(f"    {q['name']:6} {str(b.shape):14} {'exact' if same else 'MISMATCH'}"
                      f" ({diff} differ, {100 * zeros:.0f}% zero, "
                      f"{100 * saturated:.0f}% saturated)")
            failed += 0 if same else 1
    return failed


def random_layers(count, seed=SEED + 1):
    """Return random INT8 convolution and depthwise layers with their inputs and scales."""
    rng = np.random.default_rng(seed)
    cases = []
    for _ in range(count):
        op = OP_DWCONV if rng.random() < 0.3 else OP_CONV
        k = int(rng.integers(1, 8))
        pads = [int(v) for v in rng.integers(0, min(k, 4), size=4)]
        h, w = int(rng.integers(k, 14)), int(rng.integers(k, 14))
        in_c = int(rng.integers(1, 24))
        out_c = in_c if op == OP_DWCONV else int(rng.integers(1, 20))
        layer = Layer(op=op, kh=k, kw=k, stride2=bool(rng.integers(2)), padt=pads[0],
                      padb=pads[1], padl=pads[2], padr=pads[3], in_w=w, in_h=h, in_c=in_c,
                      out_c=out_c, relu=bool(rng.integers(2)),
                      pool=bool(rng.integers(2)))
        if layer.pool and (layer.out_h < 2 or layer.out_w < 2):
            layer.pool = False
        x = rng.integers(-128, 128, size=(h, w, in_c))
        shape = (out_c, k, k) if op == OP_DWCONV else (out_c, k, k, in_c)
        layer.weights = rng.integers(-128, 128, size=shape)
        level = max(np.percentile(np.abs(layer_acc(layer, x)), 95), 1.0)
        x_scale = f32(2.0 ** rng.uniform(-8, 0))
        w_scale = (2.0 ** rng.uniform(-8, -2, size=out_c)).astype(np.float32)
        y_scale = f32(float(x_scale) * float(w_scale.mean()) * level / 127)
        layer.scale = np.array([f32(f32(x_scale * w_scale[c]) / y_scale) for c in range(out_c)],
                               dtype=np.float32)
        layer.bias = rng.integers(-int(level), int(level) + 1, size=out_c)
        quant = {"name": "layer", "x_scale": x_scale, "w_scale": w_scale, "y_scale": y_scale}
        cases.append((layer, quant, x))
    return cases


def compare_random(count=40, verbose=True):
    """Return the number of random single layers that differ from onnxruntime."""
    failed = 0
    for index, (layer, quant, x) in enumerate(random_layers(count)):
        reference = run_onnx_single(layer, quant, x)
        ours = run_layer(layer, x)
        if reference.shape != ours.shape or not np.array_equal(reference, ours):
            failed += 1
            if verbose:
                print(f"  random layer {index} differs: {layer}")
    if verbose:
        print(f"  {count - failed} of {count} random layers exact")
    return failed


def run_onnx_single(layer, quant, x):
    import onnxruntime

    model = onnx_model([layer], [quant], x.shape)
    options = onnxruntime.SessionOptions()
    options.graph_optimization_level = onnxruntime.GraphOptimizationLevel.ORT_DISABLE_ALL
    session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                           providers=["CPUExecutionProvider"])
    result = session.run(None, {"input": x[None].astype(np.int8)})[0]
    return np.transpose(result[0], (1, 2, 0)).astype(np.int64)


def gesture_case(name="gesture_net"):
    """Return the network as one job of the block, layers 3 and 4 cascaded."""
    from gen_cases import fit_tile_rows
    from wf_case import Case

    x, layers, _ = build_network()
    c = Case(name, SEED)
    in_addr = c.alloc(8 * INPUT_SIZE * INPUT_SIZE)
    c.put_map(in_addr, INPUT_SIZE, x, False)
    previous_addr = in_addr
    for index, layer in enumerate(layers):
        layer.in_a, layer.in_b, layer.out_a, layer.out_b = 0, 1, 2, 3
        layer.casin = index == 3
        layer.casout = index == 2
        if layer.casin:
            layer.in_a = 2
            layer.out_a = 0
        if not layer.casin:
            layer.in_addr = previous_addr
            layer.in_pitch = layer.in_w * layer.in_wpp
        layer.out_pix = layer.out_wpp
        layer.out_pitch = layer.st_w * layer.out_pix
        if index == 3:
            layer.next_s2 = 0
        if layer.op != OP_FC:
            layer.t = fit_tile_rows(layer)
            layer.tg = max(1, min(layer.ngroups, 2048 // layer.group_words))
            tiles = len(layer.row_tiles)
            layer.in_dbl = tiles > 1 and not layer.casin
            layer.out_dbl = tiles > 1 and not layer.casout
        layer.w_addr = c.alloc(8 * layer.ngroups * layer.group_words)
        if not layer.casout:
            layer.out_addr = c.alloc(8 * layer.st_h * layer.out_pitch)
            previous_addr = layer.out_addr
    job = c.add_job(layers)
    c.finish()
    c.standard_start(axi_seed=SEED)
    c.push(job)
    c.standard_end()
    return c


# Slots of the stream: (IN_A, OUT_A) per layer. Every map that fits a slot and
# feeds a layer that can take it stays on chip. pw4 stores because a fully
# connected layer cannot read the scratchpad. The slots avoid slot 0 after
# conv1, so the next frame's first input can go there while fc5 runs.
STREAM_SLOTS = [(0, 2), (2, 3), (3, 2), (2, 3), (1, 2)]


def gesture_stream_case(name="gesture_stream", frames=STREAM_FRAMES):
    """Return the network cascaded on chip, run on a stream of frames pushed as queued jobs."""
    import copy

    from gen_cases import fit_tile_rows
    from wf_case import Case

    x, network, _ = build_network()
    c = Case(name, SEED + 1)

    # Share the weights of every frame
    w_addrs = [c.alloc(8 * layer.ngroups * layer.group_words) for layer in network]
    jobs = []
    for frame in stream_frames(x, frames):
        in_addr = c.alloc(8 * INPUT_SIZE * INPUT_SIZE)
        c.put_map(in_addr, INPUT_SIZE, frame, False)
        previous_addr = in_addr
        layers = []
        for index, base in enumerate(network):
            layer = copy.copy(base)
            layer.in_a, layer.out_a = STREAM_SLOTS[index]
            layer.in_b, layer.out_b = layer.in_a, layer.out_a
            layer.casin = 1 <= index <= 3
            layer.casout = index <= 2
            if not layer.casin:
                layer.in_addr = previous_addr
                layer.in_pitch = layer.in_w * layer.in_wpp
            layer.out_pix = layer.out_wpp
            layer.out_pitch = layer.st_w * layer.out_pix
            if index + 1 < len(network):
                layer.next_s2 = network[index + 1].s2
            if layer.op != OP_FC:
                layer.t = fit_tile_rows(layer)
                layer.tg = max(1, min(layer.ngroups, 2048 // layer.group_words))
                assert len(layer.row_tiles) == 1
            layer.w_addr = w_addrs[index]
            if not layer.casout:
                layer.out_addr = c.alloc(8 * layer.st_h * layer.out_pitch)
                previous_addr = layer.out_addr
            layers.append(layer)
        jobs.append(c.add_job(layers))
    assert all(code == 0 for job in jobs for code in job["codes"])
    c.finish()
    c.standard_start(axi_seed=SEED)
    for job in jobs:
        c.push(job)

    # Wait for the last frame, then check that every job completed
    c.line(f"wait_idle {c.wait_budget()}")
    c.standard_end()
    return c


def main():
    parser = argparse.ArgumentParser(description="Check the model against onnxruntime")
    parser.add_argument("--case", help="also write the network cases into this folder")
    args = parser.parse_args()
    print("gesture network: model against onnxruntime, layer by layer")
    failed = compare()
    print("random layers: model against onnxruntime")
    failed += compare_random()
    if args.case:
        for build in (gesture_case, gesture_stream_case):
            path = build().write(args.case)
            print(f"  case written to {path}")
    print("onnxruntime check: " + ("PASS" if failed == 0 else f"FAIL ({failed} layers differ)"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
