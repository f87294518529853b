"""Bank images in the format of the interface specification, and the memory file of the loader tests."""

import os

MAGIC = 0x31424B50
BEATS = 1280
MEM_BEATS = 32768
ROWS = 32

OK, ERR_MAGIC, ERR_LAYERS = 1, 3, 4


def network(rng, k1, step, layers):
    """Layer sizes (K, N) of a chained network with K1 inputs and STEP outputs."""
    sizes = []
    k = k1
    for layer in range(layers):
        n = step if layer == layers - 1 else int(rng.integers(1, ROWS + 1))
        sizes.append((k, n))
        k = n
    return sizes


def image(rng, sizes, layers=None, magic=MAGIC, fields=None):
    """Beats of one image; fields overrides descriptor fields of one layer for faulty images."""
    layers = len(sizes) if layers is None else layers
    beats = [0] * BEATS
    beats[0] = magic | (layers & 0x7) << 32
    wbase = 0
    descs = []
    for index, (k, n) in enumerate(sizes):
        desc = {"k": k, "n": n, "act": int(rng.integers(0, 4)), "shift": int(rng.integers(0, 32)),
                "wbase": wbase}
        if fields and fields[0] == index:
            desc.update(fields[1])
        descs.append(desc)
        wbase += k
    for index, desc in enumerate(descs[:4]):
        beats[1 + index] = (desc["k"] & 0x7F | (desc["n"] & 0x3F) << 8 | (desc["act"] & 3) << 16
                            | (desc["shift"] & 0x1F) << 24 | (desc["wbase"] & 0xFF) << 32)
    for beat in range(8, 16):
        beats[beat] = int.from_bytes(rng.bytes(16), "little")
    for index, desc in enumerate(descs[:4]):
        for row in range(ROWS):
            if row < desc["n"]:
                value = int.from_bytes(rng.bytes(10), "little")
                beats[16 + 32 * index + row] = value
    for index, desc in enumerate(descs[:4]):
        for step in range(desc["k"]):
            word_index = desc["wbase"] + step
            if word_index >= 256:
                continue
            word = 0
            for row in range(min(desc["n"], ROWS)):
                real, imag = (int(v) & 0xFF for v in rng.integers(-127, 128, 2))
                word |= (real | imag << 8) << (16 * row)
            for part in range(4):
                beats[256 + 4 * word_index + part] = (word >> (128 * part)) & ((1 << 128) - 1)
    return beats


def faulty_images(rng, k1, step):
    """One image per header or layer-count rule, with its expected result."""
    base = network(rng, k1, step, 3)
    cases = [
        ("bad magic number", image(rng, base, magic=MAGIC ^ 0x100), ERR_MAGIC),
        ("zero layers", image(rng, base, layers=0), ERR_LAYERS),
        ("five layers", image(rng, base, layers=5), ERR_LAYERS),
        ("K of layer 0 differs from K1", image(rng, base, fields=(0, {"k": k1 - 4})), ERR_LAYERS),
        ("K differs from N of the layer before", image(rng, base, fields=(1, {"k": base[0][1] ^ 1})),
         ERR_LAYERS),
        ("N of the last layer differs from STEP", image(rng, network(rng, k1, step + 2, 3)), ERR_LAYERS),
        ("N of 33", image(rng, [(k1, 33), (33, 16)]), ERR_LAYERS),
        ("K of 65", image(rng, [(65, 16)]), ERR_LAYERS),
        ("weights beyond word 255", image(rng, base, fields=(0, {"wbase": 220})), ERR_LAYERS),
        ("N of 0", image(rng, base, fields=(1, {"n": 0})), ERR_LAYERS),
    ]
    return cases


def write(out, images, rng):
    """Place images at their bases in a random memory and write mem.hex and images.txt."""
    memory = [int.from_bytes(rng.bytes(16), "little") for _ in range(MEM_BEATS)]
    with open(os.path.join(out, "images.txt"), "w") as handle:
        handle.write("%d\n" % len(images))
        for name, base, k1, step, expect, beats in images:
            assert base % 64 == 0 and base // 16 + BEATS <= MEM_BEATS, name
            memory[base // 16:base // 16 + BEATS] = beats
            handle.write("%x %d %d %d\n" % (base, k1, step, expect))
            print("image at 0x%05x: %s, expect result %d" % (base, name, expect))
    with open(os.path.join(out, "mem.hex"), "w") as handle:
        for value in memory:
            handle.write("%032x\n" % value)
