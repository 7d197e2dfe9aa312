"""Permutation network of the DEM slots and its router."""

import argparse
import random
import sys

import numpy as np

WORD_BITS = 32
FULL_Z_MAX = 64


class Network:
    def __init__(self, z_max):
        if not 2 <= z_max <= FULL_Z_MAX:
            raise ValueError(f"Z_MAX {z_max} out of range")
        self.z_max = z_max
        self.n = max(1, (z_max - 1).bit_length())
        self.lanes = 1 << self.n
        self.stages = 2 * self.n - 1
        self.switches = self.lanes // 2
        self.bits = self.stages * self.switches
        self.word_count = -(-self.bits // WORD_BITS)

    def distance(self, stage):
        return min(stage, 2 * self.n - 2 - stage)

    def switch_lanes(self, stage, switch):
        d = self.distance(stage)
        a = ((switch >> d) << (d + 1)) | (switch & ((1 << d) - 1))
        return a, a + (1 << d)

    def _run(self, setting, lanes, order):
        for stage in order:
            for switch in range(self.switches):
                if setting >> (stage * self.switches + switch) & 1:
                    a, b = self.switch_lanes(stage, switch)
                    lanes[a], lanes[b] = lanes[b], lanes[a]
        return lanes

    def _lanes(self, values):
        values = np.asarray(values)
        if values.shape != (self.z_max,):
            raise ValueError(f"expected {self.z_max} values, got shape {values.shape}")
        lanes = np.zeros(self.lanes, dtype=values.dtype)
        lanes[: self.z_max] = values
        return lanes

    def forward(self, setting, values):
        return self._run(setting, self._lanes(values), range(self.stages))[: self.z_max]

    def inverse(self, setting, values):
        return self._run(setting, self._lanes(values), reversed(range(self.stages)))[: self.z_max]

    def permutation(self, setting):
        return self._run(setting, np.arange(self.lanes), range(self.stages))[: self.z_max]

    def words(self, setting):
        if not 0 <= setting < 1 << self.bits:
            raise ValueError("setting out of range")
        return [(setting >> (WORD_BITS * w)) & 0xFFFFFFFF for w in range(self.word_count)]

    def from_words(self, words):
        if len(words) != self.word_count:
            raise ValueError(f"expected {self.word_count} words, got {len(words)}")
        setting = 0
        for w, word in enumerate(words):
            setting |= (int(word) & 0xFFFFFFFF) << (WORD_BITS * w)
        if setting >> self.bits:
            raise ValueError("bits set past the last setting bit")
        return setting


def _loop(source):
    """Stage bits of a network of len(source) lanes, stages[s][k], for source[output] = input."""
    size = len(source)
    if size == 2:
        return [[source[0]]]
    output_of = [0] * size
    for output, lane in enumerate(source):
        output_of[lane] = output

    # two-colour the outputs so that every outer switch feeds both subnetworks
    colour = [None] * size
    for start in range(0, size, 2):
        output = start
        while colour[output] is None:
            colour[output], colour[output ^ 1] = 0, 1
            output = output_of[source[output ^ 1] ^ 1]

    half = size // 2
    inner = [[0] * half, [0] * half]
    for output in range(size):
        inner[colour[output]][output >> 1] = source[output] >> 1
    even, odd = _loop(inner[0]), _loop(inner[1])

    first = [colour[output_of[2 * k]] for k in range(half)]
    last = [colour[2 * k] for k in range(half)]
    middle = [[bit for pair in zip(e, o) for bit in pair] for e, o in zip(even, odd)]
    return [first] + middle + [last]


def route(network, pairs):
    pairs = [(int(lane), int(column)) for lane, column in pairs]
    used_lanes, used_columns = set(), set()
    for lane, column in pairs:
        for index, used, what in ((lane, used_lanes, "check lane"), (column, used_columns, "DEM column")):
            if not 0 <= index < network.z_max:
                raise ValueError(f"{what} {index} out of range")
            if index in used:
                raise ValueError(f"{what} {index} repeated")
            used.add(index)

    # free outputs take free inputs in ascending order
    source = [None] * network.lanes
    for lane, column in pairs:
        source[lane] = column
    free = iter(j for j in range(network.lanes) if j not in used_columns)
    for lane in range(network.lanes):
        if source[lane] is None:
            source[lane] = next(free)

    setting = 0
    for stage, bits in enumerate(_loop(source)):
        for switch, bit in enumerate(bits):
            setting |= bit << (stage * network.switches + switch)
    mask = sum(1 << lane for lane in used_lanes)
    return setting, mask


def split_row(edges, z_max=None):
    edges = [(int(lane), int(column)) for lane, column in edges]
    if len(set(edges)) != len(edges):
        raise ValueError("edge repeated")
    touching = {}
    for e, (lane, column) in enumerate(edges):
        if min(lane, column) < 0 or z_max is not None and max(lane, column) >= z_max:
            raise ValueError(f"edge {(lane, column)} out of range")
        for node in ((0, lane), (1, column)):
            touching.setdefault(node, []).append(e)
            if len(touching[node]) > 2:
                raise ValueError(f"{'check lane' if node[0] == 0 else 'DEM column'} {node[1]} has more than two edges")

    slot = [None] * len(edges)

    def walk(e, node):
        side = 0
        while e is not None and slot[e] is None:
            slot[e] = side
            side ^= 1
            lane, column = edges[e]
            node = (1, column) if node == (0, lane) else (0, lane)
            e = next((f for f in touching[node] if f != e), None)

    # paths from an end first, then the even cycles
    for e, (lane, column) in enumerate(edges):
        for node in ((0, lane), (1, column)):
            if slot[e] is None and len(touching[node]) == 1:
                walk(e, node)
    for e, (lane, _) in enumerate(edges):
        if slot[e] is None:
            walk(e, (0, lane))

    return [[edge for edge, s in zip(edges, slot) if s == side] for side in (0, 1)]


def connects(network, setting, mask, pairs):
    source = network.permutation(setting)
    got = {(i, int(source[i])) for i in range(network.z_max) if mask >> i & 1}
    return got == set(pairs) and all(column < network.z_max for _, column in got)


# route and split tests for the C router


def random_cases(seed):
    rng = random.Random(seed)
    cases = []
    for z_max in (2, 3, 4, 5, 16, 24, 64):
        lanes = list(range(z_max))
        cases.append(("route", z_max, []))
        cases.append(("route", z_max, [(i, i) for i in lanes]))
        cases.append(("route", z_max, [(i, z_max - 1 - i) for i in lanes]))
        for size in range(z_max + 1):
            checks, columns = rng.sample(lanes, size), rng.sample(lanes, size)
            cases.append(("route", z_max, list(zip(checks, columns))))
        for _ in range(20):
            cases.append(("route", z_max, list(zip(rng.sample(lanes, z_max), rng.sample(lanes, z_max)))))
        cases.append(("route", z_max, [(0, 0), (0, 1)]))
        cases.append(("route", z_max, [(0, 1), (1, 1)]))
        cases.append(("route", z_max, [(z_max, 0)]))
        cases.append(("route", z_max, [(0, z_max)]))
        for _ in range(10):
            cases.append(("split", z_max, random_row(rng, z_max)))
        cases.append(("split", z_max, [(0, 0), (0, 0)]))
        cases.append(("split", z_max, [(0, z_max)]))
        if z_max >= 3:
            cases.append(("split", z_max, [(0, 0), (0, 1), (0, 2)]))
            cases.append(("split", z_max, [(0, 1), (1, 1), (2, 1)]))
    return cases


def random_row(rng, z_max):
    """Union of two random partial permutations, without repeated edges."""
    edges = set()
    for _ in range(2):
        size = rng.randrange(z_max + 1)
        edges.update(zip(rng.sample(range(z_max), size), rng.sample(range(z_max), size)))
    edges = sorted(edges)
    rng.shuffle(edges)
    return edges


def row_cases(z_max, dem_columns):
    """Split and route cases of one code, where dem_columns[j] lists the (block-row, check lane) edges of column j."""
    rows = {}
    for column, edges in enumerate(dem_columns):
        for row, lane in edges:
            rows.setdefault(row, []).append((lane, column))
    cases = []
    for row in sorted(rows):
        cases.append(("split", z_max, rows[row]))
        cases.extend(("route", z_max, slot) for slot in split_row(rows[row], z_max))
    return cases


def dem_cases():
    """Slot edge lists of the DEM variants of the test codes, routed at the full build's Z_MAX."""
    import codes

    return [case for variant in codes.dem_variants().values() for case in row_cases(FULL_Z_MAX, variant.edges)]


def write_cases(path, cases):
    with open(path, "w") as out:
        for kind, z_max, pairs in cases:
            out.write(" ".join([kind, str(z_max)] + [f"{i} {j}" for i, j in pairs]) + "\n")


def read_cases(path):
    cases = []
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            numbers = [int(x) for x in fields[2:]]
            cases.append((fields[0], int(fields[1]), list(zip(numbers[::2], numbers[1::2]))))
    return cases


def check_route(z_max, pairs, fields):
    network = Network(z_max)
    try:
        route(network, pairs)
    except ValueError:
        return None if fields == ["error"] else "expected an error"
    if len(fields) != network.word_count + 1 + z_max:
        return f"expected {network.word_count} words, a mask and {z_max} sources"
    try:
        numbers = [int(x, 16) for x in fields]
        setting = network.from_words(numbers[: network.word_count])
    except ValueError as error:
        return str(error)
    mask = numbers[network.word_count]
    if not connects(network, setting, mask, pairs):
        return "setting does not connect the pairs"
    if numbers[network.word_count + 1 :] != network.permutation(setting).tolist():
        return "permutation differs from the model"
    if (setting, mask) != route(network, pairs):
        return "setting differs from the model's route"
    return None


def check_split(z_max, pairs, fields):
    try:
        split_row(pairs, z_max)
    except ValueError:
        return None if fields == ["error"] else "expected an error"
    if len(fields) != len(pairs) or any(x not in ("0", "1") for x in fields):
        return "expected one slot per edge"
    for side in "01":
        chosen = [pair for pair, x in zip(pairs, fields) if x == side]
        if len({i for i, _ in chosen}) != len(chosen) or len({j for _, j in chosen}) != len(chosen):
            return f"slot {side} repeats a check lane or a DEM column"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--write", metavar="CASES", help="write the test cases")
    parser.add_argument("--check", nargs=2, metavar=("CASES", "RESULTS"), help="check the router's results")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.write:
        write_cases(args.write, dem_cases() + random_cases(args.seed))
    if args.check:
        cases = read_cases(args.check[0])
        with open(args.check[1]) as lines:
            results = [line.split() for line in lines]
        if len(results) != len(cases):
            sys.exit(f"{len(cases)} cases, {len(results)} results")
        failures = 0
        for number, ((kind, z_max, pairs), fields) in enumerate(zip(cases, results)):
            problem = check_route(z_max, pairs, fields) if kind == "route" else check_split(z_max, pairs, fields)
            if problem:
                failures += 1
                print(f"case {number} ({kind}, Z_MAX {z_max}): {problem}")
        print(f"{len(cases) - failures} passed, {failures} failed")
        sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
