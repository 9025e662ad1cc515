import numpy as np

from rwb_model.construct import CRC, FROZEN, PAYLOAD
from rwb_model.crc import rnti_mask_word
from rwb_model.encode import polar_transform


def sat(x):
    return min(max(int(x), -127), 127)


def f(a, b):
    sign = -1 if (a < 0) != (b < 0) else 1
    return sign * min(abs(a), abs(b))


def leaf_llr(alpha, u_prefix, leaf):
    if len(alpha) == 1:
        return alpha[0]
    m = len(alpha) // 2
    if leaf < m:
        return leaf_llr([f(alpha[i], alpha[i + m]) for i in range(m)], u_prefix, leaf)
    beta = polar_transform(np.array(u_prefix[:m], dtype=np.uint8))
    right = [sat(alpha[i + m] - alpha[i]) if beta[i] else sat(alpha[i + m] + alpha[i]) for i in range(m)]
    return leaf_llr(right, u_prefix[m:], leaf - m)


def penalty(llr, bit):
    decision = 1 if llr < 0 else 0
    return abs(llr) if bit != decision else 0


def reference_decode(code, channel, rnti_values, union_mask):
    masks = [rnti_mask_word(r) for r in rnti_values]
    paths = [dict(u=[], metric=0, alive=union_mask, syndrome=0, payload=[0] * code.dci_size)]
    seen = 0
    offset = 0
    alpha = [int(x) for x in channel]
    for leaf in range(code.n_size):
        kind = code.kind[leaf]
        llrs = [leaf_llr(alpha, p["u"], leaf) for p in paths]
        if kind == FROZEN:
            for p, llr in zip(paths, llrs):
                p["metric"] = min(4095, p["metric"] + penalty(llr, 0))
                p["u"] = p["u"] + [0]
            continue
        children = []
        for rank, (p, llr) in enumerate(zip(paths, llrs)):
            for bit in (0, 1):
                children.append((min(4095, p["metric"] + penalty(llr, bit)), rank, bit))
        children.sort()
        survivors = []
        for metric, rank, bit in children[: min(2 * len(paths), 8)]:
            parent = paths[rank]
            child = dict(u=parent["u"] + [bit], metric=metric, alive=parent["alive"],
                         syndrome=parent["syndrome"], payload=list(parent["payload"]))
            if kind == PAYLOAD:
                k = int(code.index[leaf])
                child["payload"][k] = bit
                if bit:
                    child["syndrome"] ^= int(code.payload_rows[k])
            survivors.append(child)
        if kind == CRC:
            t = int(code.index[leaf])
            for child in survivors:
                child["syndrome"] ^= child["u"][-1] << t
            seen |= 1 << t
        for child in survivors:
            for r in range(len(masks)):
                if (child["alive"] >> r) & 1 and (child["syndrome"] ^ code.crc_offset ^ masks[r]) & seen:
                    child["alive"] &= ~(1 << r)
        lowest = survivors[0]["metric"]
        for child in survivors:
            child["metric"] -= lowest
        offset = min((1 << 20) - 1, offset + lowest)
        paths = survivors
        if all(p["alive"] == 0 for p in paths):
            return paths, offset, True
    order = sorted(range(len(paths)), key=lambda q: (paths[q]["metric"], q))
    return [paths[q] for q in order], offset, False
