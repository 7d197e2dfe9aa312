import itertools
import random

import numpy as np
import pytest

import benes

SIZES = [2, 3, 4, 5, 16, 24, 64]


def random_setting(network, rng):
    return rng.getrandbits(network.bits)


# network


@pytest.mark.parametrize("z_max, stages, bits, words", [(64, 11, 352, 11), (16, 7, 56, 2), (4, 3, 6, 1), (3, 3, 6, 1),
                                                        (2, 1, 1, 1), (24, 9, 144, 5)])
def test_sizes(z_max, stages, bits, words):
    network = benes.Network(z_max)
    assert (network.stages, network.bits, network.word_count) == (stages, bits, words)


def test_stage_wiring():
    four = benes.Network(4)
    assert four.permutation(1 << 0).tolist() == [1, 0, 2, 3]
    assert four.permutation(1 << 2).tolist() == [2, 1, 0, 3]
    assert four.permutation(1 << 3).tolist() == [0, 3, 2, 1]
    assert four.permutation(1 << 5).tolist() == [0, 1, 3, 2]
    eight = benes.Network(8)
    assert [eight.switch_lanes(2, k) for k in range(4)] == [(0, 4), (1, 5), (2, 6), (3, 7)]
    assert [eight.switch_lanes(3, k) for k in range(4)] == [(0, 2), (1, 3), (4, 6), (5, 7)]
    assert eight.permutation(1 << (2 * 4 + 1)).tolist() == [0, 5, 2, 3, 4, 1, 6, 7]
    assert eight.permutation(1 << (3 * 4 + 2)).tolist() == [0, 1, 2, 3, 6, 5, 4, 7]


def test_stage_order_is_forward():
    four = benes.Network(4)
    # stage 0 exchanges lanes 0 and 1, then stage 1 exchanges lanes 0 and 2
    assert four.permutation(1 << 0 | 1 << 2).tolist() == [2, 0, 1, 3]
    assert four.forward(1 << 0 | 1 << 2, np.array([10, 11, 12, 13])).tolist() == [12, 10, 11, 13]
    assert four.inverse(1 << 0 | 1 << 2, np.array([12, 10, 11, 13])).tolist() == [10, 11, 12, 13]


def test_every_permutation_of_four_lanes_is_reached():
    four = benes.Network(4)
    reached = {tuple(four.permutation(setting).tolist()) for setting in range(1 << four.bits)}
    assert reached == set(itertools.permutations(range(4)))


@pytest.mark.parametrize("z_max", SIZES)
def test_random_settings_permute(z_max):
    network = benes.Network(z_max)
    rng = random.Random(z_max)
    for _ in range(20):
        setting = random_setting(network, rng)
        source = network.permutation(setting)
        assert len(set(source.tolist())) == z_max and source.max() < network.lanes
        if z_max == network.lanes:
            assert sorted(source.tolist()) == list(range(z_max))
        values = np.array([rng.randrange(1000) + 1 for _ in range(z_max)])
        sent = network.forward(setting, values)
        assert sent.tolist() == [values[j] if j < z_max else 0 for j in source]
        back = network.inverse(setting, values)
        assert all(back[source[i]] == values[i] for i in range(z_max) if source[i] < z_max)
        if z_max == network.lanes:
            assert np.array_equal(network.inverse(setting, sent), values)
            assert np.array_equal(network.forward(setting, network.inverse(setting, values)), values)


def test_other_dtypes():
    network = benes.Network(16)
    setting = random_setting(network, random.Random(5))
    flags = np.arange(16) % 3 == 0
    assert network.forward(setting, flags).dtype == bool
    assert np.array_equal(network.inverse(setting, network.forward(setting, flags)), flags)
    assert network.forward(setting, list(range(16))).tolist() == network.permutation(setting).tolist()


@pytest.mark.parametrize("z_max", SIZES)
def test_words(z_max):
    network = benes.Network(z_max)
    rng = random.Random(z_max)
    setting = random_setting(network, rng)
    words = network.words(setting)
    assert len(words) == network.word_count and network.from_words(words) == setting
    assert words[-1] >> (network.bits - 32 * (network.word_count - 1)) == 0
    assert network.words(1 << (network.bits - 1))[(network.bits - 1) // 32] == 1 << ((network.bits - 1) % 32)
    if network.bits % 32:
        with pytest.raises(ValueError):
            network.from_words([0] * (network.word_count - 1) + [1 << 31])


# router


def assert_routes(network, pairs):
    setting, mask = benes.route(network, pairs)
    assert benes.connects(network, setting, mask, pairs)
    assert mask == sum(1 << i for i, _ in pairs)


@pytest.mark.parametrize("z_max", SIZES)
def test_route_partial_permutations(z_max):
    network = benes.Network(z_max)
    rng = random.Random(z_max)
    lanes = range(z_max)
    assert_routes(network, [])
    assert_routes(network, [(i, i) for i in lanes])
    assert_routes(network, [(i, z_max - 1 - i) for i in lanes])
    for size in range(z_max + 1):
        assert_routes(network, list(zip(rng.sample(lanes, size), rng.sample(lanes, size))))
    for _ in range(10):
        assert_routes(network, list(zip(rng.sample(lanes, z_max), rng.sample(lanes, z_max))))


def test_route_takes_numpy_pairs():
    network = benes.Network(64)
    pairs = np.array([[63, 0], [0, 63]])
    setting, mask = benes.route(network, pairs)
    assert mask == 1 << 63 | 1 and benes.connects(network, setting, mask, [(63, 0), (0, 63)])


def test_route_is_deterministic():
    network = benes.Network(16)
    pairs = [(3, 9), (0, 15), (7, 7)]
    assert benes.route(network, pairs) == benes.route(network, list(reversed(pairs)))


@pytest.mark.parametrize("pairs", [[(0, 1), (0, 2)], [(0, 1), (2, 1)], [(16, 0)], [(0, 16)], [(-1, 0)]])
def test_route_refuses_bad_lists(pairs):
    with pytest.raises(ValueError):
        benes.route(benes.Network(16), pairs)


# row split


def assert_split(edges):
    slots = benes.split_row(edges)
    assert sorted(slots[0] + slots[1]) == sorted(edges)
    for slot in slots:
        assert len({i for i, _ in slot}) == len(slot) and len({j for _, j in slot}) == len(slot)
    return slots


@pytest.mark.parametrize("z_max", [4, 16, 64])
def test_split_random_rows(z_max):
    rng = random.Random(z_max)
    network = benes.Network(z_max)
    for _ in range(20):
        for slot in assert_split(benes.random_row(rng, z_max)):
            assert_routes(network, slot)


def test_split_paths_and_cycles():
    assert assert_split([(0, 0), (0, 1), (1, 0), (1, 1)]) == [[(0, 0), (1, 1)], [(0, 1), (1, 0)]]
    assert_split([(0, 1), (2, 1), (2, 3), (4, 3), (4, 5)])
    assert_split([(0, 0), (0, 1), (1, 1), (1, 2), (2, 2), (2, 3), (3, 3), (3, 0), (5, 4)])
    assert benes.split_row([]) == [[], []]


@pytest.mark.parametrize("edges", [[(0, 0), (0, 1), (0, 2)], [(0, 1), (1, 1), (2, 1)], [(0, 0), (0, 0)],
                                   [(-1, 0)]])
def test_split_refuses_bad_rows(edges):
    with pytest.raises(ValueError):
        benes.split_row(edges)


def test_row_cases():
    dem_columns = [[(0, 3), (1, 3)], [(0, 3), (0, 5)], [(1, 0)], [(0, 5)]]
    cases = benes.row_cases(16, dem_columns)
    assert [kind for kind, _, _ in cases] == ["split", "route", "route"] * 2
    assert cases[0] == ("split", 16, [(3, 0), (3, 1), (5, 1), (5, 3)])
    for kind, z_max, pairs in cases:
        if kind == "route":
            assert_routes(benes.Network(z_max), pairs)
