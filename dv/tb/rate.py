# Line-rate figures and access counts

from model.geometry import LINK_SCRUB_KINDS, cells_of

# Requirements with all 12 ports at line rate
RATE_TARGETS = {64: 0.420, 65: 0.830}
FULL_PORTS = 12
LINK_PER_CELL_LIMIT = 2.0


def rate_target(length, ports):
    """Cell rate required of this many ports at line rate, scaled from the figure for all 12."""
    return RATE_TARGETS[length] * ports / FULL_PORTS


def window_rates(window_start, window_end):
    """Cycles of a window and the data writes and reads per cycle in it."""
    cycles = window_end["cycles"] - window_start["cycles"]
    writes = (window_end["writes"] - window_start["writes"]) / cycles
    reads = (sum(window_end["reads"]) - sum(window_start["reads"])) / cycles
    return cycles, writes, reads


def delivered_cells(env):
    """Cells sent on each egress port, a multicast cell once per copy."""
    delivered = [0] * env.geometry.num_ports
    for delivery in env.model.deliveries:
        delivered[delivery.copy.port] += cells_of(len(delivery.copy.expected))
    return delivered


def access_counts(env, start, end):
    """Data writes, data reads per port, link accesses by kind and the link accesses in the budget between two
    counter snapshots."""
    reads = [e - s for e, s in zip(end["reads"], start["reads"])]
    writes = end["writes"] - start["writes"]
    links = {kind: end["links"][kind] - start["links"][kind] for kind in end["links"]}
    budget = sum(count for kind, count in links.items() if kind not in LINK_SCRUB_KINDS)
    return writes, reads, links, budget


def log_links(env, links, budget, cells):
    env.log.info("link accesses per delivered cell %.3f (limit %.1f): %s", budget / cells, LINK_PER_CELL_LIMIT,
                 {kind: round(count / cells, 3) for kind, count in links.items()})
