"""Export of a bank network to real-valued quantized ONNX operators"""

import numpy as np

from . import pp

OPSET = 21
# onnxruntime 1.31 reads models up to IR version 13
IR_VERSION = 10
# The requantization runs in float64, which is exact while |acc + bias| * scale stays below 2^53
EXACT_LIMIT = 1 << 53


def _real_matrix(weights):
    """Real INT8 matrix [2K, 2N] that maps [x_re, x_im] to [y_re, y_im]."""
    w = np.asarray(weights)
    wr = w.real.astype(np.int8).T
    wi = w.imag.astype(np.int8).T
    top = np.concatenate([wr, wi], axis=1)
    bottom = np.concatenate([-wi, wr], axis=1)
    return np.concatenate([top, bottom], axis=0)


def _table_arrays(table):
    base = np.zeros(64, np.float64)
    slope = np.zeros(64, np.float64)
    for entry in range(64):
        base[entry], slope[entry] = pp.table_entry(table, entry)
    return base, slope


def build(network):
    """ONNX model of the network, input 'x' int8 [M, 2*K1], output 'y' int8 [M, 2*N]."""
    import onnx
    from onnx import TensorProto, helper, numpy_helper

    nodes = []
    inits = []

    def const(name, value):
        inits.append(numpy_helper.from_array(np.asarray(value), name))
        return name

    def node(op, inputs, output, **attrs):
        nodes.append(helper.make_node(op, inputs, [output], **attrs))
        return output

    zero8 = const("zero_i8", np.array(0, np.int8))
    low = const("sat_low", np.array(-128.0))
    high = const("sat_high", np.array(127.0))
    act_in = "x"
    for index, layer in enumerate(network.layers):
        tag = "l%d_" % index
        weights = const(tag + "w", _real_matrix(layer.weights))
        bias = np.concatenate([layer.bias_i, layer.bias_q]).astype(np.float64)
        scale = np.concatenate([layer.scale, layer.scale]).astype(np.float64)
        # Integer dot products, the engine's 32-bit accumulators
        acc = node("MatMulInteger", [act_in, weights, zero8, zero8], tag + "acc")
        accf = node("Cast", [acc], tag + "accf", to=TensorProto.DOUBLE)
        # Bias, scale and shift, rounded half to even by Round and saturated by Clip
        biased = node("Add", [accf, const(tag + "bias", bias)], tag + "biased")
        scaled = node("Mul", [biased, const(tag + "scale", scale)], tag + "scaled")
        shifted = node("Mul", [scaled, const(tag + "shift", np.array(2.0 ** -layer.shift))],
                       tag + "shifted")
        rounded = node("Round", [shifted], tag + "rounded")
        value = node("Clip", [rounded, low, high], tag + "sat")
        # Activation on each real part
        if layer.act == pp.ACT_RELU:
            value = node("Relu", [value], tag + "relu")
        elif layer.act == pp.ACT_TABLE:
            base, slope = _table_arrays(network.table)
            offset = node("Add", [value, const(tag + "c128", np.array(128.0))], tag + "offset")
            entry_f = node("Floor", [node("Mul", [offset, const(tag + "quarter", np.array(0.25))],
                                          tag + "entry_q")], tag + "entry_f")
            entry = node("Cast", [entry_f], tag + "entry", to=TensorProto.INT64)
            part = node("Sub", [offset, node("Mul", [entry_f, const(tag + "c4", np.array(4.0))],
                                             tag + "entry_4")], tag + "part")
            base_v = node("Gather", [const(tag + "base", base), entry], tag + "base_v")
            slope_v = node("Gather", [const(tag + "slope", slope), entry], tag + "slope_v")
            step = node("Floor", [node("Mul", [node("Mul", [slope_v, part], tag + "ramp"),
                                               const(tag + "q", np.array(0.25))], tag + "ramp_q")],
                        tag + "step")
            value = node("Clip", [node("Add", [base_v, step], tag + "pwl"), low, high], tag + "pwl_sat")
        act_in = node("Cast", [value], tag + "out" if index + 1 < len(network.layers) else "y",
                      to=TensorProto.INT8)
    k1 = network.layers[0].k
    n_last = network.layers[-1].n
    graph = helper.make_graph(
        nodes, "pkd_network",
        [helper.make_tensor_value_info("x", TensorProto.INT8, [None, 2 * k1])],
        [helper.make_tensor_value_info("y", TensorProto.INT8, [None, 2 * n_last])],
        inits)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)], ir_version=IR_VERSION)
    onnx.checker.check_model(model)
    return model


def exact_bound(network, windows):
    """Largest |acc + bias| * scale of any layer on these windows, to check the float64 limit."""
    from . import network as net
    acts = np.asarray(windows)
    peak = 0
    for layer in network.layers:
        acc = acts @ layer.weights.T
        for part, bias in ((acc.real, layer.bias_i), (acc.imag, layer.bias_q)):
            value = np.abs((part + bias[None, :]) * layer.scale[None, :])
            peak = max(peak, int(np.max(value)))
        acts = net.forward(net.Network(layers=[layer], table=network.table), acts)
    return peak


def run(model, windows):
    """Outputs [M, N] complex of the ONNX model in onnxruntime for INT8 windows [M, K1]."""
    import onnxruntime

    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                           providers=["CPUExecutionProvider"])
    w = np.asarray(windows)
    x = np.concatenate([w.real, w.imag], axis=1).astype(np.int8)
    y = session.run(["y"], {"x": x})[0].astype(np.int64)
    half = y.shape[1] // 2
    return y[:, :half] + 1j * y[:, half:]
