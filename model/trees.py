"""Weighted successor trees and the conditional trees twig-seq stores.

The procedures follow D. V. Speransky, "Lectures on the Theory of Experiments with Finite
Automata", lecture "Experiments with automata having a weighted input alphabet": the successor
tree of A-groups (collections of sigma-sets), each vertex flagged with the weight of the word
leading to it, cut into the synchronizing, homing and diagnostic trees by the lecture's
branch-cutting rules; the minimum-weight sequence is the word of the lightest goal vertex.
"""

from dataclasses import dataclass, field

import numpy as np

NONE, CHILD, LEAF = 0, 1, 2


# ------------------------------------------------------------------ successor tree
def successor(machine, group, symbol, split=True):
    """The symbol-successor of an A-group: every sigma-set is split by the response to the symbol
    (not for a synchronizing tree, where responses are not observed), then every state is
    replaced by its successor. Groups are canonical: sorted tuples of sorted tuples."""
    result = []
    for sigma in group:
        states = np.asarray(sigma, dtype=np.int64)
        nxt = machine.next_state[states, symbol]
        if not split:
            result.append(tuple(sorted(set(int(s) for s in nxt))))
            continue
        out = machine.output[states, symbol]
        for response in np.unique(out):
            result.append(tuple(sorted(int(s) for s in nxt[out == response])))
    return tuple(sorted(result))


def _is_simple(group):
    return all(len(sigma) == 1 for sigma in group)


def _is_homogeneous(group):
    return all(len(set(sigma)) == 1 for sigma in group)


def _is_multiple(group):
    return any(len(set(sigma)) < len(sigma) for sigma in group)


def _is_single(group):
    return len(group[0]) == 1


def _never(group):
    return False


# kind: (split by response, goal vertex, dead vertex, the vertex kind that cuts heavier ones)
KINDS = {
    "sync": (False, _is_single, _never, _is_single),
    "homing": (True, _is_homogeneous, _never, _is_simple),
    "diag": (True, _is_simple, _is_multiple, _is_simple),
}


@dataclass
class Vertex:
    """One vertex of the successor tree: its A-group, flag (word weight), level and word."""

    group: tuple
    flag: int
    level: int
    word: tuple
    goal: bool = False
    leaf: bool = False
    children: list = field(default_factory=list)


def successor_tree(machine, initial_states, weights, kind, max_vertices=200000):
    """Builds the synchronizing ("sync"), homing or diagnostic ("diag") tree for the initial
    set S0 with symbol weights w(x) > 0, level by level, with the lecture's cutting rules. A
    vertex S of level k becomes a leaf when
      - it is a goal vertex (sync: |S| = 1; homing: every sigma-set homogeneous; diag: every
        sigma-set simple), or, for the diagnostic tree, it is multiple;
      - a vertex S* = S on a preceding level has a smaller flag;
      - a vertex on a preceding level has a smaller flag and is a goal vertex (sync, diag) or
        simple (homing: the lecture cuts by a simple vertex; with it the Table 1.1 homing tree
        has the 16 homogeneous or simple vertices the lecture counts).
    Returns the list of all vertices (the root first). Symbols of weight 0 are not used."""
    split, is_goal, is_dead, cuts = KINDS[kind]
    symbols = [x for x in range(machine.n_inputs) if weights[x] > 0]
    root_group = (tuple(sorted(set(initial_states))),)
    root = Vertex(root_group, 0, 0, ())
    vertices = [root]
    best_flag = {}  # A-group -> least flag on the levels before the current one
    best_cut = None  # least flag of a cutting vertex on the levels before the current one
    level = [root]
    while level:
        for vertex in level:
            vertex.goal = is_goal(vertex.group)
            earlier = best_flag.get(vertex.group)
            vertex.leaf = (
                vertex.goal
                or is_dead(vertex.group)
                or (earlier is not None and vertex.flag > earlier)
                or (best_cut is not None and vertex.flag > best_cut)
            )
        for vertex in level:
            if vertex.group not in best_flag or vertex.flag < best_flag[vertex.group]:
                best_flag[vertex.group] = vertex.flag
            if cuts(vertex.group) and (best_cut is None or vertex.flag < best_cut):
                best_cut = vertex.flag
        next_level = []
        for vertex in level:
            if vertex.leaf:
                continue
            for symbol in symbols:
                child = Vertex(
                    successor(machine, vertex.group, symbol, split),
                    vertex.flag + int(weights[symbol]),
                    vertex.level + 1,
                    vertex.word + (symbol,),
                )
                vertex.children.append(child)
                next_level.append(child)
        vertices.extend(next_level)
        if len(vertices) > max_vertices:
            raise RuntimeError(f"successor tree above {max_vertices} vertices")
        level = next_level
    return vertices


def minimum_weight_sequence(machine, initial_states, weights, kind, max_vertices=200000):
    """The minimum-weight synchronizing, homing or diagnostic sequence: the word of the goal
    vertex with the least flag (the first such vertex in level order). Returns (word, weight),
    or None when the tree has no goal vertex (no such sequence exists)."""
    vertices = successor_tree(machine, initial_states, weights, kind, max_vertices)
    goals = [v for v in vertices if v.goal]
    if not goals:
        return None
    best = min(goals, key=lambda v: v.flag)
    return best.word, best.flag


# ------------------------------------------------------------------ stored (conditional) tree
@dataclass
class Node:
    """A stored node: input symbol, sync flag and one (kind, value) per response branch."""

    x: int
    sync: bool
    branches: list


@dataclass
class StoredTree:
    """What one bank of the sequencer holds: nodes (index = node number), symbol weights and
    the output alphabet. Every CHILD index is above its parent's."""

    nodes: list
    weights: list
    yalpha: set

    def heaviest_path(self):
        """Weight of the heaviest root-to-leaf path, as the validator computes it."""
        height = {}
        for index in range(len(self.nodes) - 1, -1, -1):
            node = self.nodes[index]
            branches = node.branches[:1] if node.sync else node.branches
            below = [height[v] for kind, v in branches if kind == CHILD]
            height[index] = self.weights[node.x] + max(below, default=0)
        return height[0]


def _label(state):
    """Leaf label of a state: its number as in the document, 1..n."""
    return state + 1


def sync_tree(word, final_state, weights, yalpha):
    """A synchronizing sequence as a path of sync nodes: branch 0 leads on, the last node's
    branch 0 is the leaf of the state the sequence synchronizes to."""
    nodes = []
    for index, symbol in enumerate(word):
        value = (LEAF, _label(final_state)) if index == len(word) - 1 else (CHILD, index + 1)
        nodes.append(Node(symbol, True, [value] + [(NONE, 0)] * 3))
    return StoredTree(nodes, list(weights), set(yalpha))


def conditional_tree(machine, word, initial_states, weights, kind, n_branches=4, max_nodes=32):
    """The preset homing or diagnostic sequence turned into the conditional tree the sequencer
    stores: one node per (position in the word, responses so far), the response selecting the
    branch; a response no candidate state can give is NONE; after the last symbol the leaf names
    the final state (homing) or the initial state (diagnostic). Nodes are numbered breadth
    first, so every child index is above its parent's. Returns None above max_nodes nodes."""
    nodes, queue = [], [(0, [(s, s) for s in initial_states])]
    while len(nodes) < len(queue):
        depth, candidates = queue[len(nodes)]
        symbol = word[depth]
        branches = []
        for response in range(n_branches):
            sub = [(init, machine.step(cur, symbol)[0]) for init, cur in candidates
                   if machine.step(cur, symbol)[1] == response]
            if not sub:
                branches.append((NONE, 0))
            elif depth == len(word) - 1:
                labels = {init if kind == "diag" else cur for init, cur in sub}
                assert len(labels) == 1, "the word does not solve the experiment"
                branches.append((LEAF, _label(labels.pop())))
            else:
                branches.append((CHILD, len(queue)))
                queue.append((depth + 1, sub))
        nodes.append(Node(symbol, False, branches))
        if len(queue) > max_nodes:
            return None
    return StoredTree(nodes, list(weights), set(machine.output_alphabet()))


def adaptive_tree(machine, initial_states, weights, kind, n_branches=4, max_nodes=32, depth=None):
    """Adaptive homing or diagnostic tree: the next symbol is chosen per branch so that the
    heaviest path is as light as possible (the conditional experiment of the lecture, with the
    successor rule applied to each response class on its own). Value iteration over candidate
    sets of (initial, current) states, at most `depth` symbols per path. Returns None when no
    tree exists within the depth or it needs more than max_nodes nodes."""
    symbols = [x for x in range(machine.n_inputs) if weights[x] > 0]
    depth = depth or machine.n_states * 2

    def solved(cands):
        labels = {init if kind == "diag" else cur for init, cur in cands}
        return len(labels) == 1

    def split(cands, symbol):
        classes = {}
        for init, cur in cands:
            nxt, out = machine.step(cur, symbol)
            classes.setdefault(out, []).append((init, nxt))
        result = {}
        for out, sub in classes.items():
            if kind == "diag" and len({c for _, c in sub}) < len({i for i, _ in sub}):
                return None  # two initial states merged: they can never be told apart
            result[out] = tuple(sorted(set(sub)))
        return result

    memo = {}

    def cost(cands, budget_depth):
        if solved(cands):
            return 0, None
        if budget_depth == 0:
            return None, None
        key = (cands, budget_depth)
        if key in memo:
            return memo[key]
        best = (None, None)
        for symbol in symbols:
            classes = split(cands, symbol)
            if classes is None or (len(classes) == 1 and next(iter(classes.values())) == cands):
                continue
            worst = 0
            for sub in classes.values():
                sub_cost, _ = cost(sub, budget_depth - 1)
                if sub_cost is None:
                    worst = None
                    break
                worst = max(worst, sub_cost)
            if worst is not None:
                total = worst + int(weights[symbol])
                if best[0] is None or total < best[0]:
                    best = (total, symbol)
        memo[key] = best
        return best

    start = tuple(sorted((s, s) for s in initial_states))
    if cost(start, depth)[0] is None:
        return None
    nodes, queue = [], [(start, depth)]
    while len(nodes) < len(queue):
        cands, left = queue[len(nodes)]
        symbol = cost(cands, left)[1]
        classes = split(cands, symbol)
        branches = []
        for response in range(n_branches):
            if response not in classes:
                branches.append((NONE, 0))
            elif solved(classes[response]):
                init, cur = classes[response][0]
                branches.append((LEAF, _label(init if kind == "diag" else cur)))
            else:
                branches.append((CHILD, len(queue)))
                queue.append((classes[response], left - 1))
        nodes.append(Node(symbol, False, branches))
        if len(queue) > max_nodes:
            return None
    return StoredTree(nodes, list(weights), set(machine.output_alphabet()))


def random_tree(rng, weights, yalpha, max_nodes=12, sync_share=0.2, n_branches=4, labels=31):
    """A random tree that passes VALIDATE: breadth-first numbering, random symbols among those of
    non-zero weight, some sync nodes, and a random mix of CHILD, LEAF and NONE branches."""
    symbols = [x for x, w in enumerate(weights) if w > 0]
    nodes, count = [], 1
    while len(nodes) < count:
        sync = bool(rng.random() < sync_share)
        branches = []
        for response in range(1 if sync else n_branches):
            pick = rng.random()
            if pick < 0.45 and count < max_nodes:
                branches.append((CHILD, count))
                count += 1
            elif pick < 0.85 or sync:
                branches.append((LEAF, int(rng.integers(0, labels + 1))))
            else:
                branches.append((NONE, 0))
        branches += [(NONE, 0)] * (n_branches - len(branches))
        nodes.append(Node(int(rng.choice(symbols)), sync, branches))
    return StoredTree(nodes, list(weights), set(yalpha))
