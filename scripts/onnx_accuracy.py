#!/usr/bin/env python3
"""Latent and decoder accuracy of the block against floating-point ONNX networks.

The networks take the case parameters and settings, with the hardware's clipping ranges
but no intermediate rounding. "generate" writes the input frames for test_accuracy into
the run folder and "check" compares the latents, rebuilt grids and err that the test
wrote there. The latents are checked in the reset shape and in the shapes of
ACCURACY_SHAPES, each with the words of its case set. The float encoder of a shape is
the usual network with that shape's convolution (valid windows at stride 1), its filters
and latents, and its dense weights taken from the words in the index order of the layer
shape. The float decoder is fed the latents of the block in the reset shape, and the
rebuilt grids and err must equal the NumPy integer decoder exactly.

The half-link lines take the accuracy sets of gen_cases.py, whose latents are W bits wide
and whose DENSE_SHIFT was picked on these frames. Their float encoder clamps to the signed
W-bit range as the block saturates to it. On every line each latent of the block must
equal the NumPy integer encoder.

The latents are also checked with a dead-channel mask in use (ACCURACY_MASKS, a mask set
of gen_cases.py with the settings of one of its masks). Its float encoder computes the
live channels as usual and takes the masked channels' activations from the NumPy integer
interpolation, so the line measures the encoder's arithmetic as the others do.
"""

import argparse
import pathlib
import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper, numpy_helper

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import gen_cases  # noqa: E402

FRAMES = gen_cases.ACCURACY_FRAMES
REQUIRED_SHARE = 0.99
FRAME_FILE = "accuracy_frames.hex"
LATENT_FILE = "accuracy_latents.txt"
DECODER_FILE = "accuracy_decoder.txt"
CASES = pathlib.Path(__file__).resolve().parent.parent / "dv" / "tests" / "cases"

# shape sets of gen_cases.py whose latents test_accuracy writes to accuracy_latents_<name>.txt
ACCURACY_SHAPES = ("s1f2k16", "s2f4k8") + tuple(gen_cases.ACCURACY_SETS)

# mask set and mask whose latents test_accuracy writes to accuracy_latents_<set>_<mask>.txt
ACCURACY_MASKS = (("mask", "random"),)


def read_cases(name="", mask_name=""):
    """Encoder words, shifts, shape and DEAD_MASK of the main set, of a shape set or of one
    mask of a mask set."""
    suffix = f"_{name}" if name else ""
    settings = f"settings{suffix}_{mask_name}.txt" if mask_name else f"settings{suffix}.txt"
    path = CASES / f"params{suffix}.hex"
    if not path.exists():
        raise SystemExit(f"FAIL: {path} missing")
    lines = path.read_text().split("\n")
    words = np.array([int(x, 16) for x in lines if x and not x.startswith("#")], dtype=np.int64)
    if words.size != gen_cases.PARAM_WORDS:
        raise SystemExit(f"FAIL: {path.name} holds {words.size} words")
    shifts = {}
    shape = dict(gen_cases.RESET_SHAPE)
    mask = 0
    for line in (CASES / settings).read_text().split("\n"):
        if line and not line.startswith("#"):
            key, value = line.split()
            if key == "dead_mask":
                mask = int(value, 16)
            elif key == "conv_stride":
                shape["stride"] = int(value)
            elif key == "conv_filters":
                shape["filters"] = int(value)
            elif key in ("latents", "dec_filters", "latent_bits", "link_half"):
                shape[key] = int(value)
            else:
                shifts[key.replace("_shift", "")] = int(value)
    if not {"act", "conv", "dense", "esum"} <= set(shifts):
        raise SystemExit(f"FAIL: {settings} holds {sorted(shifts)}")
    return words, shifts, shape, mask


def read_decoder_cases():
    path = CASES / "dec_params.hex"
    if not path.exists():
        raise SystemExit(f"FAIL: {path} missing")
    lines = path.read_text().split("\n")
    words = np.array([int(x, 16) for x in lines if x and not x.startswith("#")], dtype=np.int64)
    if words.size != gen_cases.DEC_PARAM_WORDS:
        raise SystemExit(f"FAIL: dec_params.hex holds {words.size} words")
    shifts = {}
    for line in (CASES / "settings_dec.txt").read_text().split("\n"):
        if line and not line.startswith("#"):
            name, value = line.split()
            shifts[name.replace("_shift", "")] = int(value)
    if set(shifts) != {"dec_dense", "dec_conv", "frames"}:
        raise SystemExit(f"FAIL: settings_dec.txt holds {sorted(shifts)}")
    return words, shifts


def dense_matrix(p, shape):
    """Dense weights and biases against the flattened convolution output of the shape.

    Output (f, i, j) of a stride-2 filter is centre (2i, 2j) and output (f, i, j) of a
    stride-1 filter is centre (i + 1, j + 1). Latents from K on get no weight or bias.
    """
    size = 4 if shape["stride"] == 2 else 6
    weights = np.zeros((shape["filters"] * size * size, 16))
    for n, entry in enumerate(gen_cases.dense_table(shape)):
        if entry is None:
            continue
        f, row, col = entry
        i, j = (row // 2, col // 2) if shape["stride"] == 2 else (row - 1, col - 1)
        weights[f * size * size + i * size + j] = p["dw"][:, n]
    bias = p["db"].astype(np.float64)
    weights[:, shape["latents"]:] = 0
    bias[shape["latents"]:] = 0
    return weights, bias


def float_network(words, shifts, shape=gen_cases.RESET_SHAPE, mask=0):
    """Float encoder; with a mask it takes a second input, "replaced", whose masked
    channels stand in for its own activations."""
    p = gen_cases.unpack(words)
    f32 = np.float32
    filters = shape["filters"]
    z_min, z_max = gen_cases.latent_range(shape)
    dense_weights, dense_bias = dense_matrix(p, shape)
    if shape["stride"] == 2:
        conv_args = {"strides": [2, 2], "pads": [1, 1, 1, 1]}
    else:
        conv_args = {"strides": [1, 1], "pads": [0, 0, 0, 0]}

    def const(name, value):
        return numpy_helper.from_array(np.asarray(value, dtype=f32), name)

    inits = [
        const("ped", p["ped"]), const("gain", p["gain"] / 16.0), const("zs", p["zs"]),
        const("act_scale", p["scale"] / 2.0 ** shifts["act"]),
        const("zero", 0.0), const("e_max", 65535.0), const("a_max", 255.0),
        const("cw", p["cw"][:filters].reshape(filters, 1, 3, 3)), const("cb", p["cb"][:filters]),
        const("conv_scale", 1.0 / 2.0 ** shifts["conv"]),
        const("dw", dense_weights), const("db", dense_bias),
        const("dense_scale", 1.0 / 2.0 ** shifts["dense"]),
        const("z_min", float(z_min)), const("z_max", float(z_max)),
        numpy_helper.from_array(np.array([-1, 1, 8, 8], dtype=np.int64), "grid_shape"),
    ]
    nodes = [
        # capture
        helper.make_node("Sub", ["x", "ped"], ["x_ped"]),
        helper.make_node("Relu", ["x_ped"], ["d"]),
        helper.make_node("Mul", ["d", "gain"], ["e_gain"]),
        helper.make_node("Min", ["e_gain", "e_max"], ["e_sat"]),
        helper.make_node("GreaterOrEqual", ["e_sat", "zs"], ["keep"]),
        helper.make_node("Where", ["keep", "e_sat", "zero"], ["e"]),
        helper.make_node("Mul", ["e", "act_scale"], ["a_lin"]),
        helper.make_node("Clip", ["a_lin", "zero", "a_max"], ["a"]),
        # convolution
        helper.make_node("Reshape", ["a_grid" if mask else "a", "grid_shape"], ["grid"]),
        helper.make_node("Conv", ["grid", "cw", "cb"], ["y"], kernel_shape=[3, 3], **conv_args),
        helper.make_node("Relu", ["y"], ["y_pos"]),
        helper.make_node("Mul", ["y_pos", "conv_scale"], ["h_lin"]),
        helper.make_node("Clip", ["h_lin", "zero", "a_max"], ["h_grid"]),
        helper.make_node("Flatten", ["h_grid"], ["h"], axis=1),
        # dense layer
        helper.make_node("Gemm", ["h", "dw", "db"], ["z"]),
        helper.make_node("Mul", ["z", "dense_scale"], ["z_lin"]),
        helper.make_node("Clip", ["z_lin", "z_min", "z_max"], ["latent"]),
    ]
    inputs = [helper.make_tensor_value_info("x", TensorProto.FLOAT, [None, 64])]
    if mask:
        inits.append(numpy_helper.from_array(gen_cases.mask_channels(mask), "masked"))
        inputs.append(helper.make_tensor_value_info("replaced", TensorProto.FLOAT, [None, 64]))
        nodes.insert(8, helper.make_node("Where", ["masked", "replaced", "a"], ["a_grid"]))
    graph = helper.make_graph(
        nodes, "brienz_ae_float", inputs,
        [helper.make_tensor_value_info("latent", TensorProto.FLOAT, [None, 16]),
         helper.make_tensor_value_info("a", TensorProto.FLOAT, [None, 64])],
        inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    onnx.checker.check_model(model)
    return onnxruntime.InferenceSession(model.SerializeToString(),
                                        providers=["CPUExecutionProvider"])


def float_decoder(words, shifts):
    """Dense layer, ReLU and clip, then the transposed convolution that mirrors the encoder's
    convolution (output row 2i - 1 + u from input row i), ReLU and clip."""
    p = gen_cases.unpack_decoder(words)
    f32 = np.float32

    def const(name, value):
        return numpy_helper.from_array(np.asarray(value, dtype=f32), name)

    inits = [
        const("ew", p["ew"].T), const("eb", p["eb"]),
        const("dense_scale", 1.0 / 2.0 ** shifts["dec_dense"]),
        const("tw", p["tw"].reshape(8, 1, 3, 3)), const("tb", [p["tb"]]),
        const("conv_scale", 1.0 / 2.0 ** shifts["dec_conv"]),
        const("zero", 0.0), const("a_max", 255.0),
        numpy_helper.from_array(np.array([-1, 8, 4, 4], dtype=np.int64), "hidden_shape"),
    ]
    nodes = [
        helper.make_node("Gemm", ["latent", "ew", "eb"], ["s"]),
        helper.make_node("Mul", ["s", "dense_scale"], ["s_lin"]),
        helper.make_node("Clip", ["s_lin", "zero", "a_max"], ["hidden"]),
        helper.make_node("Reshape", ["hidden", "hidden_shape"], ["hidden_grid"]),
        helper.make_node("ConvTranspose", ["hidden_grid", "tw", "tb"], ["y"], kernel_shape=[3, 3],
                         strides=[2, 2], pads=[1, 1, 1, 1], output_padding=[1, 1]),
        helper.make_node("Mul", ["y", "conv_scale"], ["y_lin"]),
        helper.make_node("Clip", ["y_lin", "zero", "a_max"], ["grid_square"]),
        helper.make_node("Flatten", ["grid_square"], ["grid"], axis=1),
    ]
    graph = helper.make_graph(
        nodes, "brienz_ae_float_decoder",
        [helper.make_tensor_value_info("latent", TensorProto.FLOAT, [None, 16])],
        [helper.make_tensor_value_info("grid", TensorProto.FLOAT, [None, 64])],
        inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    onnx.checker.check_model(model)
    return onnxruntime.InferenceSession(model.SerializeToString(),
                                        providers=["CPUExecutionProvider"])


def read_rows(path, width):
    """Rows of integers, None with a message when the file is missing or malformed."""
    if not path.exists():
        print(f"FAIL: {path} missing")
        return None
    rows = [line.split() for line in path.read_text().split("\n")
            if line and not line.startswith("#")]
    if len(rows) != FRAMES or any(len(r) != width for r in rows):
        print(f"FAIL: {path} holds {len(rows)} rows, {FRAMES} rows of {width} fields needed")
        return None
    return rows


def check_decoder(directory, frames, words, shifts, rtl_latent, activations):
    """Rebuilt grids and err of the block: exact against NumPy, reported against float."""
    dec_words, dec_shifts = read_decoder_cases()
    rows = read_rows(directory / DECODER_FILE, 66)
    if rows is None:
        return 1
    try:
        rtl_grid = np.array([r[:64] for r in rows], dtype=np.int64)
        rtl_err = np.array([r[64] for r in rows], dtype=np.int64)
        rtl_bits = np.array([[int(r[65][1]), int(r[65][0])] for r in rows], dtype=np.int64)
    except (ValueError, IndexError) as error:
        print(f"FAIL: {directory / DECODER_FILE} unparsed: {error}")
        return 1

    encoded = gen_cases.encode(frames, words, shifts)
    integer = gen_cases.decode(encoded["latent"], encoded["act"], dec_words, dec_shifts)
    rthr = gen_cases.unpack_decoder(dec_words)["rthr"]

    session = float_decoder(dec_words, dec_shifts)
    grid = session.run(["grid"], {"latent": rtl_latent.astype(np.float32)})[0].astype(np.float64)
    err = ((activations - grid) ** 2).sum(axis=1)
    float_bits = (err[:, None] > rthr[None, :]).astype(np.int64)
    rtl_recon = (rtl_err[:, None] > rthr[None, :]).astype(np.int64)

    grid_exact = rtl_grid == integer["grid"]
    err_exact = rtl_err == integer["err"]
    bits_exact = rtl_bits == integer["recon"]
    within = (np.abs(rtl_grid - grid) <= 1.0).mean()
    agree = (rtl_recon == float_bits).all(axis=1).mean()
    print(f"rebuilt activations {rtl_grid.size}")
    print(f"RTL rebuilt activations within 1 LSB of the float decoder: {within:.4%}")
    print(f"NumPy rebuilt activations within 1 LSB of the float decoder: "
          f"{(np.abs(integer['grid'] - grid) <= 1.0).mean():.4%}")
    print(f"frames whose two reconstruction bits agree with the float decoder: {agree:.4%}")
    print(f"RTL reconstruction rates {rtl_recon.mean(axis=0)}, float {float_bits.mean(axis=0)}")
    print(f"RTL rebuilt activations equal to the NumPy integer decoder: {grid_exact.mean():.4%}")
    print(f"RTL err equal to the NumPy integer decoder: {err_exact.mean():.4%}")
    status = 0
    for name, exact in (("rebuilt activation", grid_exact), ("err", err_exact),
                        ("reconstruction anomaly bit", bits_exact)):
        if not exact.all():
            frame = int(np.flatnonzero(~exact.reshape(FRAMES, -1).all(axis=1))[0])
            print(f"FAIL: {(~exact).sum()} {name} values differ from the NumPy integer decoder, "
                  f"first in frame {frame}")
            status = 1
    return status


def accuracy_frames():
    return gen_cases.accuracy_frames()


def generate(directory):
    directory.mkdir(parents=True, exist_ok=True)
    with open(directory / FRAME_FILE, "w") as f:
        f.write("# generated by scripts/onnx_accuracy.py, do not edit\n")
        for frame in accuracy_frames():
            f.writelines(f"{w:048x}\n" for w in gen_cases.to_fe_words(frame))
    print(f"wrote {FRAMES} frames to {directory / FRAME_FILE}")
    return 0


def shape_name(shape):
    name = f"stride {shape['stride']}, {shape['filters']} filters, {shape['latents']} latents"
    if "latent_bits" in shape:
        name += (f" of {shape['latent_bits']} bits on the "
                 f"{'half' if shape.get('link_half', 0) else 'full'} link")
    return f"{name} (SHAPE {gen_cases.shape_value(shape):#06x})"


def check_latents(directory, frames, name, mask_name=""):
    """Latents of one shape, or of one mask of a mask set, against its float encoder;
    returns the status, the latents of the block and the activations of the float network."""
    words, shifts, shape, mask = read_cases(name, mask_name)
    label = f"{name}_{mask_name}" if mask_name else name
    path = directory / (f"accuracy_latents_{label}.txt" if name else LATENT_FILE)
    rows = read_rows(path, 16)
    if rows is None:
        return 1, None, None
    try:
        rtl = np.array(rows, dtype=np.int64)
    except ValueError as error:
        print(f"FAIL: {path} unparsed: {error}")
        return 1, None, None

    session = float_network(words, shifts, shape, mask)
    encoded = gen_cases.encode(frames, words, shifts, shape, mask)
    feed = {"x": frames.astype(np.float32)}
    if mask:
        feed["replaced"] = encoded["act"].astype(np.float32)
    reference, activations = session.run(["latent", "a"], feed)
    reference = reference.astype(np.float64)
    integer = encoded["latent"]
    title = shape_name(shape)
    if mask:
        title += (f" with DEAD_MASK {mask:016x} ({bin(mask).count('1')} channels, "
                  f"mask {mask_name} of set {name})")

    used = shape["latents"]
    within = np.abs(rtl[:, :used] - reference[:, :used]) <= 1.0
    share = within.mean()
    integer_share = (np.abs(integer[:, :used] - reference[:, :used]) <= 1.0).mean()
    exact = rtl == integer
    low, high = gen_cases.latent_range(shape)
    rounded = encoded["rounded"][:, :used]
    print(f"{title}: RTL latents within 1 LSB of the float encoder: {share:.4%} "
          f"of {within.size} latents ({FRAMES} frames)")
    print(f"  NumPy integer latents within 1 LSB of the float encoder: {integer_share:.4%}, "
          f"RTL latents equal to the NumPy integer encoder: {exact.mean():.4%}, "
          f"largest difference {np.abs(rtl[:, :used] - reference[:, :used]).max():.3f} LSB, "
          f"DENSE_SHIFT {shifts['dense']}, range {low} to {high}, saturated below "
          f"{np.mean(rounded < low):.2%} and above {np.mean(rounded > high):.2%}")
    status = 0
    if share < REQUIRED_SHARE:
        print(f"FAIL: {title}: {share:.4%} below {REQUIRED_SHARE:.0%}")
        status = 1
    if not exact.all():
        frame = int(np.flatnonzero(~exact.all(axis=1))[0])
        print(f"FAIL: {title}: {(~exact).sum()} latents differ from the NumPy integer encoder, "
              f"first in frame {frame}")
        status = 1
    if used < 16 and np.any(rtl[:, used:] != 0):
        print(f"FAIL: {title}: {np.count_nonzero(rtl[:, used:])} latents from K on "
              f"are not 0")
        status = 1
    return status, rtl, activations.astype(np.float64)


def check(directory):
    frames = accuracy_frames()
    status, rtl, activations = check_latents(directory, frames, "")
    for name in ACCURACY_SHAPES:
        if check_latents(directory, frames, name)[0]:
            status = 1
    for name, mask_name in ACCURACY_MASKS:
        if check_latents(directory, frames, name, mask_name)[0]:
            status = 1
    if rtl is None:
        print("FAIL: decoder not checked, the latents of the reset shape are missing")
        status = 1
    else:
        words, shifts, _, _ = read_cases()
        if check_decoder(directory, frames, words, shifts, rtl, activations):
            status = 1
    print("FAIL" if status else "PASS")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["generate", "check"])
    parser.add_argument("--dir", required=True, type=pathlib.Path)
    args = parser.parse_args()
    return generate(args.dir) if args.action == "generate" else check(args.dir)


if __name__ == "__main__":
    sys.exit(main())
