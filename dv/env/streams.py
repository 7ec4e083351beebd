"""Request streams for throughput, fairness and starvation tests"""

from .build import CoreOp
from .core import EXCLUSIVE, SHARED


async def prepare_shared(env, lines, first=0, second=4, batch=24):
    """Leave lines in the slice under a vector of both clusters, held by no core.

    A read by one core of each cluster makes the vector, and both copies are
    then dropped silently, so a later ReadShared hits without a snoop.
    """
    for start in range(0, len(lines), batch):
        chunk = lines[start:start + batch]
        await env.wait([env.request(first, CoreOp.READ_SHARED, line) for line in chunk])
        await env.wait([env.request(second, CoreOp.READ_SHARED, line) for line in chunk])
        for line in chunk:
            for core in (first, second):
                if env.cores[core].state(line) in (SHARED, EXCLUSIVE):
                    env.cores[core].drop(line)


class Stream:
    """Keeps a number of reads in flight per core, run from the cycle loop.

    A hit stream reads a fixed list of lines again and again, dropping each
    copy when it arrives. A miss stream reads lines from a generator, each once.
    """

    def __init__(self, env, cores, outstanding, lines=None, fresh=None, op=CoreOp.READ_SHARED, drop=True):
        self.env = env
        self.cores = list(cores)
        self.outstanding = outstanding
        self.lines = list(lines or [])
        self.fresh = fresh
        self.op = op
        self.drop = drop
        self.active = False
        self.issued = {core: 0 for core in self.cores}
        self.txns = []
        self.cursor = {core: index * 7 for index, core in enumerate(self.cores)}
        env.cycle_hooks.append(self.step)

    def start(self):
        self.active = True

    def stop(self):
        self.active = False

    def step(self):
        env = self.env
        if env.in_reset:
            return
        for core in self.cores:
            model = env.cores[core]
            if self.drop:
                for line in [line for line, entry in model.lines.items()
                             if entry[0] in (SHARED, EXCLUSIVE) and line not in model.by_line]:
                    model.drop(line)
            if not self.active or model.outstanding() >= self.outstanding:
                continue
            line = self._next_line(core)
            if line is not None:
                self.txns.append(model.issue(self.op, line))
                self.issued[core] += 1

    def _next_line(self, core):
        model = self.env.cores[core]
        if self.fresh is not None:
            line = next(self.fresh, None)
            if line is not None:
                self.env.prefill([line])
            return line
        for _ in range(len(self.lines)):
            line = self.lines[self.cursor[core] % len(self.lines)]
            self.cursor[core] += 1
            if model.can_issue(self.op, line):
                return line
        return None
