# Random legal traffic and deliberate protocol breaks

import pytest

from kls_model import CacheModel, Violation
from model_bench import pattern
from model_spec_slice import FAULTS, POOL_FAULTS, SpecSlice

LINES = [0x010, 0x410, 0x810, 0xC10, 0x1010, 0x011, 0x411]
MASKS = [0b00000011, 0b00001100, 0b00110000, 0b11000000]


FULL_MASKS = [0x3, 0xC, 0x30, 0xC0, 0x300, 0xC00]

# Six lines of one set against overlapping two-way masks
CROWDED_LINES = [0x020 + 0x400 * number for number in range(6)]
CROWDED_MASKS = [0b0011, 0b0110, 0b0011, 0b1100]


# Small quotas and a pool of three entries, so that lines fall back and entries are reused
POOL_QUOTAS = {0: 1, 1: 2, 2: 0, 3: 3}
POOL_ENTRIES = 3


def run(seed, steps, faults=(), max_lines=None, build="small", lines=LINES, masks=None,
        pool=False):
    model = CacheModel(build, initial=pattern)
    if masks is None:
        masks = MASKS if build == "small" else FULL_MASKS
    options = {"pool_quotas": POOL_QUOTAS, "pool_entries": POOL_ENTRIES} if pool else {}
    bench = SpecSlice(model, seed, lines, masks, max_lines=max_lines, faults=faults, **options)
    bench.run(steps)
    drained = bench.drain()
    return model, bench, drained


@pytest.mark.parametrize("seed", range(12))
def test_random_legal_traffic(seed):
    print(f"seed {seed}: random traffic of eight cores on seven lines in two sets")
    model, bench, drained = run(seed, 1500, max_lines={3: 2})
    assert drained, "the emulated slice did not drain"
    memory = lambda line: bench.memory.get(line, pattern(line))
    holders = bench.holders
    assert model.finish(memory=memory, holders=holders) == []
    print(f"checks evaluated: {dict(model.stats)}")
    for check in ("golden", "outcome", "snoop", "order", "occupancy", "directory", "memory"):
        assert model.stats[check] > 0, check


@pytest.mark.parametrize("seed", range(4))
def test_random_legal_traffic_full_build(seed):
    print(f"seed {seed}: full build, 32 cores in eight clusters on one slice")
    model, bench, drained = run(seed, 2000, max_lines={3: 2}, build="full")
    assert drained, "the emulated slice did not drain"
    assert model.finish(memory=lambda line: bench.memory.get(line, pattern(line)),
                        holders=bench.holders) == []
    assert model.stats["snoop"] > 0 and model.stats["golden"] > 0


@pytest.mark.parametrize("seed", range(8))
def test_random_crowded_set(seed):
    print(f"seed {seed}: six lines of one set over overlapping masks, misses hold invalid ways")
    model, bench, drained = run(seed, 1500, lines=CROWDED_LINES, masks=CROWDED_MASKS,
                                max_lines={1: 3})
    assert drained, "the emulated slice did not drain"
    assert model.finish(memory=lambda line: bench.memory.get(line, pattern(line)),
                        holders=bench.holders) == []
    print(f"checks evaluated: {dict(model.stats)}")
    assert model.stats["outcome"] > 0 and model.stats["occupancy"] > 0


@pytest.mark.parametrize("seed", range(12))
def test_random_pool_traffic(seed):
    print(f"seed {seed}: random traffic with pool quotas {POOL_QUOTAS} and {POOL_ENTRIES} entries")
    model, bench, drained = run(seed, 2000, max_lines={3: 2}, pool=True)
    assert drained, "the emulated slice did not drain"
    assert model.finish(memory=lambda line: bench.memory.get(line, pattern(line)),
                        holders=bench.holders) == []
    print(f"pool entries taken {bench.pool_taken}, fallbacks {bench.pool_fallbacks}; "
          f"checks evaluated: {dict(model.stats)}")
    # More takes than entries means that freed entries were taken again
    assert bench.pool_taken > POOL_ENTRIES and bench.pool_fallbacks > 0
    for part in range(bench.build.partitions):
        assert model.pool_used(0, part) == bench.pool_held(part)


EXPECTED = {
    "early_pull": {"order", "golden", "outcome"},
    "data_before_ack": {"order"},
    "skip_victim_snoop": {"snoop", "directory", "golden"},
    "drop_dirty_victim": {"golden", "quiescence"},
    "shared_for_exclusive": {"outcome"},
    "no_cluster_bit": {"outcome"},
    "read_behind_write": {"memory", "golden"},
    "no_compack_wait": {"order"},
    "victim_over_mask": {"occupancy"},
    "no_alloc_beside_free_way": {"outcome"},
    "victim_beside_free_way": {"occupancy"},
    "comp_under_cluster": {"outcome"},
    "evict_clears_cluster_bit": {"outcome"},
    "pool_over_quota": {"occupancy"},
    "pool_entry_in_use": {"outcome"},
    "pool_vector_drops_owner": {"snoop", "directory", "golden"},
    "evict_empties_pool_early": {"outcome"},
}


@pytest.mark.parametrize("fault", FAULTS + POOL_FAULTS)
def test_protocol_break_is_flagged(fault):
    print(f"deliberate test bug {fault} must be flagged")
    for seed in range(40):
        try:
            model, bench, drained = run(seed, 1500, faults=[fault], max_lines={3: 2},
                                        pool=fault in POOL_FAULTS)
            model.finish(memory=lambda line: bench.memory.get(line, pattern(line)),
                         holders=bench.holders)
        except Violation as violation:
            print(f"seed {seed}: {violation}")
            checks = {violation.check} | {other.check for other in violation.others}
            assert checks & EXPECTED[fault], str(violation)
            return
    pytest.fail(f"{fault} was never flagged")
