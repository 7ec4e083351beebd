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


async def make_dirty(env, lines, cores, keep=False, batch=48):
    """Leave lines modified: written back to the slice, or kept modified in the cores when keep is set.

    The lines are spread over the cores in turn. Call directed() first, so that
    every ReadUnique is followed by a store.
    """
    cores = list(cores)
    for start in range(0, len(lines), batch):
        chunk = lines[start:start + batch]
        owners = [cores[(start + number) % len(cores)] for number in range(len(chunk))]
        await env.wait([env.request(core, CoreOp.READ_UNIQUE, line) for core, line in zip(owners, chunk)])
        if not keep:
            await env.wait([env.request(core, CoreOp.WRITE_BACK, line) for core, line in zip(owners, chunk)])


class WriteBackFlood:
    """Keeps WriteBacks of resident lines going from some cores, run from the cycle loop.

    Each core takes a line of its own with ReadUnique, which hits once the line
    is resident, writes it and sends it back with WriteBack, again and again.
    """

    def __init__(self, env, lines_by_core, outstanding=8):
        self.env = env
        self.lines_by_core = {core: list(lines) for core, lines in lines_by_core.items()}
        self.outstanding = outstanding
        self.active = False
        self.write_backs = 0
        self.cursor = {core: 0 for core in self.lines_by_core}
        env.cycle_hooks.append(self.step)

    def start(self):
        self.active = True

    def stop(self):
        self.active = False

    def step(self):
        env = self.env
        if env.in_reset or not self.active:
            return
        for core, lines in self.lines_by_core.items():
            model = env.cores[core]
            for _ in range(len(lines)):
                if model.outstanding() >= self.outstanding:
                    break
                line = lines[self.cursor[core] % len(lines)]
                self.cursor[core] += 1
                if model.busy(line):
                    continue

                # Write an exclusive copy, drop a shared one that another core's read left behind
                if model.state(line) == EXCLUSIVE:
                    model.store(line)
                elif model.state(line) == SHARED:
                    model.drop(line)
                if model.can_issue(CoreOp.WRITE_BACK, line):
                    model.issue(CoreOp.WRITE_BACK, line)
                    self.write_backs += 1
                elif model.can_issue(CoreOp.READ_UNIQUE, line):
                    model.issue(CoreOp.READ_UNIQUE, line)
