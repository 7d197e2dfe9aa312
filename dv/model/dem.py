"""Detector-error-model columns of a bank: the permutation slots of each block-row
and the edges they give."""

import numpy as np

import benes

SLOTS_PER_ROW = 2
COL_WEIGHT_MAX = 6
RULE_SLOTS = 11
RULE_EDGES = 12
RULE_COMMIT = 13


class Dem:
    def __init__(self, z_max, nx, perms=(), commit_mask=0, source=(0, 0)):
        self.z_max = z_max
        self.nx = int(nx)
        self.network = benes.Network(z_max)
        self.perms = [[tuple(int(v) for v in slot) for slot in row] for row in perms]
        for row in self.perms:
            assert len(row) == SLOTS_PER_ROW, "a block-row has two permutation slots"
        self.commit_mask = int(commit_mask)
        self.source = tuple(int(v) for v in source)

    def slot(self, r, k):
        if r >= len(self.perms):
            return (0, 0, 0)
        return self.perms[r][k]

    def enabled(self, r, k):
        return bool(self.slot(r, k)[0])

    def permutation(self, r, k):
        return self.network.permutation(self.slot(r, k)[1])

    def connections(self, mb, z):
        """Edges (k, i, j) of every block-row below mb, j = pi_k(i)."""
        lanes = min(z, self.z_max)
        rows = []
        for r in range(mb):
            edges = []
            if self.nx > 0:
                for k in range(SLOTS_PER_ROW):
                    enable, _, mask = self.slot(r, k)
                    if not enable:
                        continue
                    pi = self.permutation(r, k)
                    edges += [(k, i, int(pi[i])) for i in range(lanes) if mask >> i & 1]
            rows.append(edges)
        return rows

    def column_checks(self, mb, z):
        checks = [[] for _ in range(self.z_max)]
        for r, edges in enumerate(self.connections(mb, z)):
            for _, i, j in edges:
                checks[j].append((r, i))
        return [sorted(c) for c in checks]

    def parity(self, mb, z):
        h = np.zeros((mb * z, self.nx), dtype=bool)
        for r, edges in enumerate(self.connections(mb, z)):
            for _, i, j in edges:
                assert j < self.nx, "edge to an inactive DEM column"
                h[r * z + i, j] ^= True
        return h

    def layer_bits(self, mb):
        return [self.nx > 0 and any(self.enabled(r, k) for k in range(SLOTS_PER_ROW)) for r in range(mb)]

    def slot_lanes(self, mb, z):
        """Per block-row, (k, pi, active) of every enabled slot over the check lanes below z."""
        rows = []
        for r in range(mb):
            slots = []
            if self.nx > 0:
                for k in range(SLOTS_PER_ROW):
                    enable, setting, mask = self.slot(r, k)
                    if not enable:
                        continue
                    pi = self.permutation(r, k)[:z].astype(np.intp)
                    active = np.array([mask >> i & 1 for i in range(z)], dtype=bool)
                    assert (pi[active] < self.nx).all(), "edge to an inactive DEM column"
                    slots.append((k, pi, active))
            rows.append(slots)
        return rows

    def committed(self):
        return np.array([self.commit_mask >> j & 1 for j in range(self.nx)], dtype=bool)

    def erased(self, flag_words, flag_beats):
        """Erased DEM columns (frames, nx) from flag words (frames, words, lanes)."""
        flag_words = np.asarray(flag_words, dtype=bool)
        erased = np.zeros((flag_words.shape[0], self.nx), dtype=bool)
        enable, word = self.source
        if flag_beats > 0 and enable and self.nx > 0:
            assert word < flag_words.shape[1], "DEM source names a flag word the window does not hold"
            assert flag_words.shape[2] >= self.nx, "flag words narrower than NX"
            erased[:] = flag_words[:, word, : self.nx]
        return erased

    def rule_errors(self, mb, z, sliding_rows=None):
        """Commit rules 11 to 13 that this description fails."""
        failed = set()
        if self.nx == 0:
            return failed
        lanes = min(z, self.z_max)
        weight = np.zeros(self.z_max, dtype=int)
        if self.nx > self.z_max:
            failed.add(RULE_SLOTS)
        for r in range(mb):
            sources = {}
            for k in range(SLOTS_PER_ROW):
                enable, setting, mask = self.slot(r, k)
                if not enable:
                    continue
                if mask >> lanes:
                    failed.add(RULE_SLOTS)
                pi = self.permutation(r, k)
                for i in range(lanes):
                    if not mask >> i & 1:
                        continue
                    j = int(pi[i])
                    if j >= self.nx:
                        failed.add(RULE_SLOTS)
                    weight[j] += 1
                    if sources.get(i) == j:
                        failed.add(RULE_EDGES)
                    sources[i] = j
                    if sliding_rows is not None and r < sliding_rows and j < self.nx and not self.commit_mask >> j & 1:
                        failed.add(RULE_COMMIT)
        if weight.max() > COL_WEIGHT_MAX:
            failed.add(RULE_EDGES)
        return failed

    @classmethod
    def from_columns(cls, z_max, columns, rows=None, nx=None, commit_mask=0, source=(0, 0)):
        network = benes.Network(z_max)
        by_row = {}
        for j, edges in enumerate(columns):
            for r, i in edges:
                by_row.setdefault(int(r), []).append((int(i), j))
        if rows is None:
            rows = max(by_row, default=0) + 1
        perms = []
        for r in range(rows):
            row = []
            for pairs in benes.split_row(by_row.get(r, []), z_max):
                if pairs:
                    setting, mask = benes.route(network, pairs)
                    row.append((1, setting, mask))
                else:
                    row.append((0, 0, 0))
            perms.append(row)
        return cls(z_max, len(columns) if nx is None else nx, perms, commit_mask, source)
