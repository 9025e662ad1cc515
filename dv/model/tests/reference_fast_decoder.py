from rwb_model.construct import CRC, FROZEN, PAYLOAD
from rwb_model.encode import polar_transform

L = 8


def sat(x):
    return min(max(int(x), -127), 127)


def f(a, b):
    sign = -1 if (a < 0) != (b < 0) else 1
    return sign * min(abs(a), abs(b))


def program(info, first, size):
    """Fast nodes of positions first to first + size - 1 by the rule table, each (type, first,
    size)."""
    window = info[first:first + size]
    if not any(window):
        return [("RATE0", first, size)]
    if size <= 32:
        if all(window):
            return [("RATE1", first, size)]
        if size >= 2 and sum(window) == 1 and window[-1]:
            return [("REP", first, size)]
        if size >= 4 and sum(window) == size - 1 and not window[0]:
            return [("SPC", first, size)]
    half = size // 2
    return program(info, first, half) + program(info, first + half, half)


def node_llrs(alpha, u, first, size):
    """LLRs of the node at first of the given size, from the subtree LLRs alpha and its decided
    u."""
    if len(alpha) == size:
        return list(alpha)
    m = len(alpha) // 2
    if first < m:
        return node_llrs([f(alpha[i], alpha[i + m]) for i in range(m)], u, first, size)
    beta = polar_transform(u[:m])
    right = [sat(alpha[i + m] - alpha[i]) if beta[i] else sat(alpha[i + m] + alpha[i])
             for i in range(m)]
    return node_llrs(right, u[m:], first - m, size)


def hard(a):
    return 1 if a < 0 else 0


def add(metric, delta):
    assert delta >= 0
    return min(4095, metric + delta)


class Path:
    def __init__(self, alive, dci_size):
        self.u = []
        self.metric = 0
        self.alive = alive
        self.syndrome = 0
        self.payload = [0] * dci_size
        self.x = []
        self.llr = []
        self.sigma = []

    def copy(self):
        other = Path(self.alive, 0)
        other.u = list(self.u)
        other.metric = self.metric
        other.syndrome = self.syndrome
        other.payload = list(self.payload)
        other.x = list(self.x)
        other.llr = self.llr
        other.sigma = self.sigma
        return other


class Decode:
    def __init__(self, union_mask, dci_size, list_size=L):
        self.paths = [Path(union_mask, dci_size)]
        self.offset = 0
        self.list_size = list_size

    def split(self, penalties, flips):
        """penalties(path) gives (d_0, d_1); flips(path) changes the child 1 decisions."""
        children = []
        for rank, path in enumerate(self.paths):
            d = penalties(path)
            for c in (0, 1):
                children.append((add(path.metric, d[c]), rank, c))
        children.sort()
        survivors = []
        for metric, rank, c in children[:min(2 * len(self.paths), self.list_size)]:
            child = self.paths[rank].copy()
            child.metric = metric
            if c:
                flips(child)
            survivors.append(child)
        lowest = survivors[0].metric
        for child in survivors:
            child.metric -= lowest
        self.offset = min((1 << 20) - 1, self.offset + lowest)
        self.paths = survivors


def reference_fast_decode(kind, index, payload_rows, crc_offset, rnti_masks, union_mask,
                          dci_size, channel, list_size=L, reject_limit=None, trace=None):
    """Paths in final order, offset and early end of a decode by the node rules. With
    reject_limit, the decode is also tested for early rejection at every node end, and the node
    of the rejection, or -1, is returned fifth. reject_limit is one largest offset that passes, or
    a function of the node number and the node that gives it. trace, a list, gets the offset at every node end."""
    n = len(channel)
    info = [int(k) != FROZEN for k in kind]
    state = Decode(union_mask, dci_size, list_size)
    seen = 0
    nodes = program(info, 0, n)
    for number, (node_type, first, m) in enumerate(nodes):
        for path in state.paths:
            path.llr = node_llrs([int(v) for v in channel], path.u, first, m)
            path.x = [hard(a) for a in path.llr]
            path.sigma = sorted(range(m), key=lambda i, a=path.llr: (abs(a[i]), i))

        if node_type == "RATE0":
            for path in state.paths:
                path.metric = add(path.metric, sum(-a for a in path.llr if a < 0))
                path.x = [0] * m
        elif node_type == "REP":
            def rep_penalty(path):
                return (sum(-a for a in path.llr if a < 0), sum(a for a in path.llr if a >= 0))

            def rep_flip(path):
                path.x = [1] * m

            for path in state.paths:
                path.x = [0] * m
            state.split(rep_penalty, rep_flip)
        elif node_type == "RATE1":
            for t in range(min(list_size - 1, m)):
                def one_penalty(path, t=t):
                    return (0, abs(path.llr[path.sigma[t]]))

                def one_flip(path, t=t):
                    path.x[path.sigma[t]] ^= 1

                state.split(one_penalty, one_flip)
        else:
            for path in state.paths:
                if sum(path.x) % 2:
                    least = path.sigma[0]
                    path.metric = add(path.metric, abs(path.llr[least]))
                    path.x[least] ^= 1
            for t in range(1, min(list_size, m)):
                def spc_penalty(path, t=t):
                    least = path.sigma[0]
                    here = abs(path.llr[path.sigma[t]])
                    if path.x[least] != hard(path.llr[least]):
                        return (0, here - abs(path.llr[least]))
                    return (0, here + abs(path.llr[least]))

                def spc_flip(path, t=t):
                    path.x[path.sigma[t]] ^= 1
                    path.x[path.sigma[0]] ^= 1

                state.split(spc_penalty, spc_flip)

        # node end
        for i in range(m):
            if kind[first + i] == CRC:
                seen |= 1 << int(index[first + i])
        for path in state.paths:
            u = [int(b) for b in polar_transform(path.x)]
            for i in range(m):
                position = first + i
                if kind[position] == FROZEN:
                    assert u[i] == 0, "a frozen position decided 1"
                elif kind[position] == PAYLOAD:
                    k = int(index[position])
                    path.payload[k] = u[i]
                    if u[i]:
                        path.syndrome ^= int(payload_rows[k])
                else:
                    path.syndrome ^= u[i] << int(index[position])
            path.u = path.u + u
        if trace is not None:
            trace.append(state.offset)
        if any(info[first:first + m]):
            for path in state.paths:
                for r, mask in enumerate(rnti_masks):
                    if (path.alive >> r) & 1 and (path.syndrome ^ crc_offset ^ mask) & seen:
                        path.alive &= ~(1 << r)
        limit = reject_limit(number, nodes[number]) if callable(reject_limit) else reject_limit
        if limit is not None and state.offset > limit:
            return state.paths, state.offset, True, nodes, number
        if any(info[first:first + m]) and all(path.alive == 0 for path in state.paths):
            return _result(state.paths, state.offset, True, nodes, reject_limit)

    order = sorted(range(len(state.paths)), key=lambda q: (state.paths[q].metric, q))
    return _result([state.paths[q] for q in order], state.offset, False, nodes, reject_limit)


def _result(paths, offset, early_end, nodes, reject_limit):
    if reject_limit is None:
        return paths, offset, early_end, nodes
    return paths, offset, early_end, nodes, -1
