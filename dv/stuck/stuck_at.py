#!/usr/bin/env python3
"""Stuck-at coverage of the self-test on a synthesized netlist"""
import argparse
import collections
import multiprocessing
import os
import re
import sys

import numpy as np
from kyupy import verilog
import numba
from kyupy import sim as ksim
from kyupy.logic_sim import LogicSim2V
from kyupy.techlib import TechLib

# ASAP7 cells used by the netlist, written with the simulator's primitives
ASAP7 = TechLib(r"""
AND2x{2,4,6}_ASAP7_75t_R input(A,B) output(Y) Y=AND2(A,B) ;
AND3x{1,2,4}_ASAP7_75t_R input(A,B,C) output(Y) Y=AND3(A,B,C) ;
AND4x{1,2}_ASAP7_75t_R input(A,B,C,D) output(Y) Y=AND4(A,B,C,D) ;
AO21x{1,2}_ASAP7_75t_R input(A1,A2,B) output(Y) Y=AO21(A1,A2,B) ;
AO22x{1,2}_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=AO22(A1,A2,B1,B2) ;
AO221x{1,2}_ASAP7_75t_R input(A1,A2,B1,B2,C) output(Y) t=AO22(A1,A2,B1,B2) Y=OR2(t,C) ;
AO222x2_ASAP7_75t_R input(A1,A2,B1,B2,C1,C2) output(Y) t=AO22(A1,A2,B1,B2) Y=AO21(C1,C2,t) ;
AO32x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2) output(Y) t=AND3(A1,A2,A3) Y=AO21(B1,B2,t) ;
AO33x2_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3) output(Y) t=AND3(A1,A2,A3) u=AND3(B1,B2,B3) Y=OR2(t,u) ;
AO331x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C) output(Y) t=AND3(A1,A2,A3) u=AND3(B1,B2,B3) Y=OR3(t,u,C) ;
AO332x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2) output(Y) t=AND3(A1,A2,A3) u=AND3(B1,B2,B3) Y=AO211(C1,C2,t,u) ;
AOI21x1_ASAP7_75t_R input(A1,A2,B) output(Y) Y=AOI21(A1,A2,B) ;
AOI211x1_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=AOI211(A1,A2,B,C) ;
AOI22x1_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=AOI22(A1,A2,B1,B2) ;
DFFHQNx{1,2,3}_ASAP7_75t_R input(D,CLK) output(QN) q=DFF(D,CLK) QN=INV1(q) ;
FAx1_ASAP7_75t_R input(A,B,CI) output(CON,SN) p=XOR2(A,B) SN=XNOR2(p,CI) g=AND2(p,CI) c=AO21(A,B,g) CON=INV1(c) ;
MAJx{2,3}_ASAP7_75t_R input(A,B,C) output(Y) w=AND2(A,B) t=OR2(A,B) Y=AO21(t,C,w) ;
BUFx{2,3,4,5}_ASAP7_75t_R input(A) output(Y) Y=BUF1(A) ;
INVx{1,2,3,4,5,6,8}_ASAP7_75t_R input(A) output(Y) Y=INV1(A) ;
NAND2x{1,2}_ASAP7_75t_R input(A,B) output(Y) Y=NAND2(A,B) ;
NAND3x{1,2}_ASAP7_75t_R input(A,B,C) output(Y) Y=NAND3(A,B,C) ;
NOR2x{1,2}_ASAP7_75t_R input(A,B) output(Y) Y=NOR2(A,B) ;
NOR3x{1,2}_ASAP7_75t_R input(A,B,C) output(Y) Y=NOR3(A,B,C) ;
OA21x2_ASAP7_75t_R input(A1,A2,B) output(Y) Y=OA21(A1,A2,B) ;
OA211x2_ASAP7_75t_R input(A1,A2,B,C) output(Y) Y=OA211(A1,A2,B,C) ;
OA22x2_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=OA22(A1,A2,B1,B2) ;
OA222x2_ASAP7_75t_R input(A1,A2,B1,B2,C1,C2) output(Y) t=OA22(A1,A2,B1,B2) u=OR2(C1,C2) Y=AND2(t,u) ;
OA33x2_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3) output(Y) t=OR3(A1,A2,A3) u=OR3(B1,B2,B3) Y=AND2(t,u) ;
OA331x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1) output(Y) t=OR3(A1,A2,A3) u=OR3(B1,B2,B3) Y=AND3(t,u,C1) ;
OA332x{1,2}_ASAP7_75t_R input(A1,A2,A3,B1,B2,B3,C1,C2) output(Y) t=OR3(A1,A2,A3) u=OR3(B1,B2,B3) v=OR2(C1,C2) Y=AND3(t,u,v) ;
OAI21x1_ASAP7_75t_R input(A1,A2,B) output(Y) Y=OAI21(A1,A2,B) ;
OAI22x1_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=OAI22(A1,A2,B1,B2) ;
OR2x{2,4,6}_ASAP7_75t_R input(A,B) output(Y) Y=OR2(A,B) ;
OR3x{1,2,4}_ASAP7_75t_R input(A,B,C) output(Y) Y=OR3(A,B,C) ;
OR4x{1,2}_ASAP7_75t_R input(A,B,C,D) output(Y) Y=OR4(A,B,C,D) ;
OR5x{1,2}_ASAP7_75t_R input(A,B,C,D,E) output(Y) t=OR4(A,B,C,D) Y=OR2(t,E) ;
XNOR2x{1,2}_ASAP7_75t_R input(A,B) output(Y) Y=XNOR2(A,B) ;
XOR2x{1,2}_ASAP7_75t_R input(A,B) output(Y) Y=XOR2(A,B) ;
TIEHIx1_ASAP7_75t_R output(H) H=__const1__() ;
TIELOx1_ASAP7_75t_R output(L) L=__const0__() ;
""")



def bits_of(value, width):
    return [(int(value) >> b) & 1 for b in range(width)]


def read_vectors(path):
    """Return the ports, the instance names and the input words of every captured vector."""
    ports = None
    names = None
    words = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("# ports"):
                ports = [(f.split(":")[0], int(f.split(":")[1])) for f in line.split()[2:]]
            elif line.startswith("# instances"):
                names = line.split()[2:]
            elif not line.startswith("#"):
                words.append([int(f.replace("x", "0").replace("z", "0"), 16) for f in line.split()])
    if ports is None or names is None or not words:
        sys.exit("stuck-at: no ports, instances or vectors in " + path)
    if any(len(w) != len(ports) * len(names) for w in words):
        sys.exit("stuck-at: a vector of " + path + " does not match its ports and instances")
    return ports, names, np.array(words, dtype=np.uint64)


# Operator codes of the simulator's cell primitives
BUF1, INV1 = ksim.BUF1, ksim.INV1
AND2, AND3, AND4 = ksim.AND2, ksim.AND3, ksim.AND4
NAND2, NAND3, NAND4 = ksim.NAND2, ksim.NAND3, ksim.NAND4
OR2, OR3, OR4 = ksim.OR2, ksim.OR3, ksim.OR4
NOR2, NOR3, NOR4 = ksim.NOR2, ksim.NOR3, ksim.NOR4
XOR2, XOR3, XOR4 = ksim.XOR2, ksim.XOR3, ksim.XOR4
XNOR2, XNOR3, XNOR4 = ksim.XNOR2, ksim.XNOR3, ksim.XNOR4
AO21, OA21, AO22, OA22 = ksim.AO21, ksim.OA21, ksim.AO22, ksim.OA22
AOI21, OAI21, AOI22, OAI22 = ksim.AOI21, ksim.OAI21, ksim.AOI22, ksim.OAI22
AO211, OA211, AOI211, OAI211 = ksim.AO211, ksim.OA211, ksim.AOI211, ksim.OAI211
MUX21 = ksim.MUX21

# Faults per batch: each fault takes a slot of 8 to 64 bits of the words, one bit per instance
BATCH = 64


@numba.njit(cache=True)
def propagate(ops, c_locs, c, line_fault, and_mask, or_mask):
    """Evaluate every cell once over 64-bit words and force the faulty lines of the batch."""
    words = c.shape[1]
    for r in range(ops.shape[0]):
        op = ops[r, 0]
        o0 = c_locs[ops[r, 1]]
        i0 = c_locs[ops[r, 2]]
        i1 = c_locs[ops[r, 3]]
        i2 = c_locs[ops[r, 4]]
        i3 = c_locs[ops[r, 5]]
        for w in range(words):
            a = c[i0, w]
            b = c[i1, w]
            d = c[i2, w]
            e = c[i3, w]
            if op == BUF1:
                v = a
            elif op == INV1:
                v = ~a
            elif op == AND2:
                v = a & b
            elif op == AND3:
                v = a & b & d
            elif op == AND4:
                v = a & b & d & e
            elif op == NAND2:
                v = ~(a & b)
            elif op == NAND3:
                v = ~(a & b & d)
            elif op == NAND4:
                v = ~(a & b & d & e)
            elif op == OR2:
                v = a | b
            elif op == OR3:
                v = a | b | d
            elif op == OR4:
                v = a | b | d | e
            elif op == NOR2:
                v = ~(a | b)
            elif op == NOR3:
                v = ~(a | b | d)
            elif op == NOR4:
                v = ~(a | b | d | e)
            elif op == XOR2:
                v = a ^ b
            elif op == XOR3:
                v = a ^ b ^ d
            elif op == XOR4:
                v = a ^ b ^ d ^ e
            elif op == XNOR2:
                v = ~(a ^ b)
            elif op == XNOR3:
                v = ~(a ^ b ^ d)
            elif op == XNOR4:
                v = ~(a ^ b ^ d ^ e)
            elif op == AO21:
                v = (a & b) | d
            elif op == OA21:
                v = (a | b) & d
            elif op == AO22:
                v = (a & b) | (d & e)
            elif op == OA22:
                v = (a | b) & (d | e)
            elif op == AOI21:
                v = ~((a & b) | d)
            elif op == OAI21:
                v = ~((a | b) & d)
            elif op == AOI22:
                v = ~((a & b) | (d & e))
            elif op == OAI22:
                v = ~((a | b) & (d | e))
            elif op == AO211:
                v = (a & b) | d | e
            elif op == OA211:
                v = (a | b) & d & e
            elif op == AOI211:
                v = ~((a & b) | d | e)
            elif op == OAI211:
                v = ~((a | b) & d & e)
            elif op == MUX21:
                v = (a & ~d) | (b & d)
            else:
                raise ValueError("unknown cell operator")
            c[o0, w] = v
        k = line_fault[ops[r, 1]]
        if k >= 0:
            for w in range(words):
                c[o0, w] = (c[o0, w] & and_mask[k, w]) | or_mask[k, w]


@numba.njit(cache=True)
def run_batch(ops, c_locs, c, stimulus, good, pi_locs, ppi_locs, ppo_locs, po_locs, line_fault,
              and_mask, or_mask, full):
    """Simulate every vector from an all-zero state and return the output bits that differed."""
    words = c.shape[1]
    c[:, :] = 0
    seen = np.zeros(words, dtype=np.uint64)
    state = np.empty((ppo_locs.shape[0], words), dtype=np.uint64)
    for t in range(stimulus.shape[0]):
        for r in range(pi_locs.shape[0]):
            for w in range(words):
                c[pi_locs[r], w] = stimulus[t, r]
        propagate(ops, c_locs, c, line_fault, and_mask, or_mask)
        for r in range(po_locs.shape[0]):
            for w in range(words):
                seen[w] |= c[po_locs[r], w] ^ good[t, r]
        done = True
        for w in range(words):
            if (seen[w] & full) != full:
                done = False
        if done:
            break
        for r in range(ppo_locs.shape[0]):
            for w in range(words):
                state[r, w] = c[ppo_locs[r], w]
        for r in range(ppi_locs.shape[0]):
            for w in range(words):
                c[ppi_locs[r], w] = state[r, w]
    return seen


@numba.njit(cache=True)
def good_run(ops, c_locs, c, stimulus, pi_locs, ppi_locs, ppo_locs, po_locs, line_fault,
             and_mask, or_mask):
    """Simulate every vector without a fault and return every output word."""
    c[:, :] = 0
    good = np.zeros((stimulus.shape[0], po_locs.shape[0]), dtype=np.uint64)
    state = np.empty(ppo_locs.shape[0], dtype=np.uint64)
    for t in range(stimulus.shape[0]):
        for r in range(pi_locs.shape[0]):
            c[pi_locs[r], 0] = stimulus[t, r]
        propagate(ops, c_locs, c, line_fault, and_mask, or_mask)
        for r in range(po_locs.shape[0]):
            good[t, r] = c[po_locs[r], 0]
        for r in range(ppo_locs.shape[0]):
            state[r] = c[ppo_locs[r], 0]
        for r in range(ppi_locs.shape[0]):
            c[ppi_locs[r], 0] = state[r]
    return good


WORKER = None


def register_of(node):
    """Name of the register that a flip-flop or port belongs to, without its bit index."""
    name = re.sub(r"\[\d+\]", "", node.name.split("~")[0])
    return re.sub(r"__S?DFF\w*$", "", name)


def reach(start, forward):
    """Registers or ports reached from a node, forward to the next flip-flops or back to the last."""
    found = set()
    seen = set()
    todo = [start]
    while todo:
        node = todo.pop()
        if node.index in seen:
            continue
        seen.add(node.index)
        lines = [x for x in (node.outs if forward else node.ins) if x is not None]
        if node.kind == "DFF" or not lines:
            found.add(register_of(node))
            continue
        todo += [line.reader if forward else line.driver for line in lines]
    return ", ".join(sorted(found))


def fault_causes(circuit, faults):
    """Count faults by the registers or outputs they reach and the registers or inputs they come from."""
    causes = collections.Counter()
    for line, model in faults:
        item = circuit.lines[line]
        causes[(reach(item.reader, True), reach(item.driver, False), model)] += 1
    return causes


def run_chunk(chunk):
    return WORKER(chunk)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("vectors")
    parser.add_argument("--target", type=float, default=95.0)
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--sample", type=int, default=0,
                        help="simulate this many faults drawn at random, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--undetected", help="write the faults that no instance detects to this file")
    args = parser.parse_args()

    # The parser takes no dollar signs in plain names, which synthesis leaves in register names
    with open(args.netlist) as handle:
        text = handle.read().replace("$", "_")
    circuit = verilog.parse(text, tlib=ASAP7, branchforks=True)
    circuit.resolve_tlib_cells(ASAP7)
    ports, names, words = read_vectors(args.vectors)
    vectors = words.shape[0]
    count = len(names)
    print(f"stuck-at: {args.netlist}, {len(circuit.cells)} cells after mapping, "
          f"{vectors} vectors of {count} instances", flush=True)

    sim = LogicSim2V(circuit, sims=count)
    s_index = {n.name: i for i, n in enumerate(circuit.io_nodes)}
    pippi = list(sim.pippi_s_locs)

    # Map every input bit to its simulator location, inputs not captured (the clock) stay low
    pi_rows = []
    for name, width in ports:
        for b in range(width):
            key = name if width == 1 and name in s_index else f"{name}[{b}]"
            if key not in s_index:
                sys.exit(f"stuck-at: the netlist has no input {key}")
            pi_rows.append(pippi.index(s_index[key]))
    pi_locs = np.array([sim.pippi_c_locs[r] for r in pi_rows], dtype=np.int64)
    po_locs = np.array([sim.poppo_c_locs[i] for i, s in enumerate(sim.poppo_s_locs)
                        if s < len(circuit.io_nodes)], dtype=np.int64)
    ppi_locs = np.array(sim.ppi_c_locs, dtype=np.int64)
    ppo_locs = np.array(sim.ppo_c_locs, dtype=np.int64)
    if len(ppi_locs) != len(ppo_locs):
        sys.exit("stuck-at: flip-flop inputs and outputs do not pair up")

    # Build the input bits of every instance, copied into every slot of a 64-bit word
    slot_bits = 8
    while slot_bits < count:
        slot_bits *= 2
    if slot_bits > 64:
        sys.exit("stuck-at: at most 64 instances fit one slot")
    slots = 64 // slot_bits
    replicate = np.uint64(sum(1 << (slot_bits * k) for k in range(slots)))
    slot_mask = (1 << slot_bits) - 1
    stimulus = np.zeros((vectors, len(pi_rows)), dtype=np.uint64)
    for t in range(vectors):
        column = np.zeros(len(pi_rows), dtype=np.uint64)
        for k in range(count):
            bits = []
            for (name, width), value in zip(ports, words[t, len(ports) * k:len(ports) * (k + 1)]):
                bits += bits_of(value, width)
            column |= np.array(bits, dtype=np.uint64) << np.uint64(k)
        stimulus[t] = column * replicate
    full = np.uint64((1 << count) - 1) * replicate
    ops = np.ascontiguousarray(sim.ops[:, :6]).astype(np.int64)
    c_locs = np.asarray(sim.c_locs, dtype=np.int64)
    locations = sim.c.shape[0]
    no_fault = np.full(len(circuit.lines) + 1, -1, dtype=np.int64)
    one = np.zeros((1, 1), dtype=np.uint64)
    good = good_run(ops, c_locs, np.zeros((locations, 1), dtype=np.uint64), stimulus, pi_locs,
                    ppi_locs, ppo_locs, po_locs, no_fault, one, one)

    fault_list = [(line.index, model) for line in circuit.lines for model in (0, 1)]
    total = len(fault_list)
    if 0 < args.sample < total:
        rng = np.random.default_rng(args.seed)
        fault_list = [fault_list[i] for i in sorted(rng.choice(total, args.sample, replace=False))]
    faults = len(fault_list)
    print(f"stuck-at: {faults} of {total} stuck-at faults simulated"
          + (f", seed {args.seed}" if faults < total else ""), flush=True)

    # Find the clock tree, whose faults the simulator neither injects nor models
    # A stuck clock line stops every flip-flop behind it, which then holds its value. Such a fault
    # counts as detected only where both stuck-at faults of each of those flip-flops' outputs are.
    clock = {}
    for line in circuit.lines:
        if line.driver.name == "i_clk" or line.driver.name.startswith("i_clk~"):
            flops = []
            todo = [line.reader]
            while todo:
                node = todo.pop()
                if node.kind == "DFF":
                    flops.append(node.outs[0].index)
                else:
                    todo += [out.reader for out in node.outs if out is not None]
            clock[line.index] = flops
    # Find the redundant faults of gates that take one net on two inputs
    # Synthesis ties pins together, for example an AO32 cell used as an AO22. A stuck value that
    # does not control the gate, on a branch that only feeds one of the tied pins, leaves the
    # gate's function unchanged, so no pattern can detect it.
    def stem(line):
        while line.driver.kind == "__fork__" and line.driver.ins and line.driver.ins[0] is not None:
            line = line.driver.ins[0]
        return line.index

    redundant = set()
    redundant_class = {}
    for node in circuit.nodes:
        kind = node.kind.rstrip("0123456789")
        if kind not in ("AND", "NAND", "OR", "NOR"):
            continue
        model = 1 if kind in ("AND", "NAND") else 0
        pins = [line for line in node.ins if line is not None]
        stems = [stem(line) for line in pins]
        for pin, source in zip(pins, stems):
            if stems.count(source) < 2:
                continue
            line = pin
            while True:
                redundant.add((line.index, model))
                redundant_class[(line.index, model)] = (node.kind, model, reach(node, True))
                driver = line.driver
                fanout = [out for out in driver.outs if out is not None]
                if driver.kind != "__fork__" or len(fanout) != 1 or not driver.ins:
                    break
                line = driver.ins[0]
    redundant &= set(fault_list)
    print(f"stuck-at: {len(redundant)} faults are redundant on gates with tied inputs, by gate, "
          "stuck value and the registers or ports the gate feeds:", flush=True)
    classes = collections.Counter(redundant_class[fault] for fault in redundant)
    for (kind, model, into), number in sorted(classes.items(), key=lambda item: -item[1]):
        print(f"  {number:4d}  stuck-at-{model} on a tied {kind} into {into}")

    clock_faults = [(line, model) for line, model in fault_list if line in clock]
    needed = {(flop, model) for line, _ in clock_faults for flop in clock[line] for model in (0, 1)}
    simulated = sorted({fault for fault in fault_list
                        if fault[0] not in clock and fault not in redundant} | needed)

    def simulate(batch):
        """Return the instances that detect each fault of a batch, as a bit mask."""
        words = (len(batch) + slots - 1) // slots
        line_fault = np.full(len(circuit.lines) + 1, -1, dtype=np.int64)
        rows = {}
        for line, _ in batch:
            rows.setdefault(line, len(rows))
        and_mask = np.full((len(rows), words), ~np.uint64(0), dtype=np.uint64)
        or_mask = np.zeros((len(rows), words), dtype=np.uint64)
        for slot, (line, model) in enumerate(batch):
            line_fault[line] = rows[line]
            field = np.uint64(slot_mask) << np.uint64(slot_bits * (slot % slots))
            if model == 0:
                and_mask[rows[line], slot // slots] &= ~field
            else:
                or_mask[rows[line], slot // slots] |= field
        seen = run_batch(ops, c_locs, np.zeros((locations, words), dtype=np.uint64), stimulus,
                         good, pi_locs, ppi_locs, ppo_locs, po_locs, line_fault, and_mask,
                         or_mask, full)
        masks = []
        for slot, fault in enumerate(batch):
            masks.append((fault, int(seen[slot // slots] >> np.uint64(slot_bits * (slot % slots)))
                           & slot_mask))
        return masks

    # Compile the faulty run once here, so that the workers inherit it
    run_batch(ops, c_locs, np.zeros((locations, 1), dtype=np.uint64), stimulus[:1], good, pi_locs,
              ppi_locs, ppo_locs, po_locs, no_fault, one, one, full)

    # Share the lines out over worker processes, which inherit the simulator by fork
    global WORKER
    WORKER = simulate
    chunks = [simulated[i:i + BATCH] for i in range(0, len(simulated), BATCH)]
    hits = {}
    with multiprocessing.get_context("fork").Pool(args.workers) as pool:
        for done, masks in enumerate(pool.imap_unordered(run_chunk, chunks), start=1):
            hits.update(masks)
            print(f"stuck-at: {done} of {len(chunks)} parts of the fault list simulated", flush=True)

    # Count each fault of the list, a clock fault through the flip-flops behind it
    all_bits = (1 << count) - 1
    detected = np.zeros(count, dtype=np.int64)
    undetected = []
    clock_detected = np.zeros(count, dtype=np.int64)
    for line, model in fault_list:
        if line in clock:
            bits = all_bits if clock[line] else 0
            for flop in clock[line]:
                bits &= hits[(flop, 0)] & hits[(flop, 1)]
        elif (line, model) in redundant and (line, model) not in hits:
            bits = 0
        else:
            bits = hits[(line, model)]
        for k in range(count):
            found = (bits >> k) & 1
            detected[k] += found
            if line in clock:
                clock_detected[k] += found
        if bits == 0:
            undetected.append((line, model))

    if args.undetected:
        with open(args.undetected, "w") as handle:
            for line, model in sorted(undetected):
                item = circuit.lines[line]
                handle.write(f"{item.driver.name} {item.driver.kind} -> {item.reader.name} "
                             f"{item.reader.kind} stuck-at-{model}"
                             + (" redundant\n" if (line, model) in redundant else "\n"))
        print(f"stuck-at: {len(undetected)} faults that no instance detects written to {args.undetected}")

    # Sort the faults that no instance detects and that are not redundant by where they act
    open_faults = [(line, model) for line, model in undetected
                   if (line, model) not in redundant and line not in clock]
    clock_open = sum(1 for line, _ in undetected if line in clock)
    print(f"stuck-at: {len(open_faults)} faults off the clock tree that are not redundant and that "
          f"no instance detects ({clock_open} more on the clock tree), by the registers or ports "
          "they feed and come from:")
    for (into, source, model), number in sorted(fault_causes(circuit, open_faults).items(),
                                                key=lambda item: -item[1]):
        print(f"  {number:4d}  stuck-at-{model} into {into} from {source}")

    # Fault coverage counts every fault, test coverage leaves the redundant faults out
    testable = faults - len(redundant)
    print(f"stuck-at: coverage per instance: detected of {faults} faults, and of the {testable} "
          f"that are not redundant")
    for k in range(count):
        print(f"  {names[k]}: {detected[k]}, fault coverage {100.0 * detected[k] / faults:.2f}%, "
              f"test coverage {100.0 * detected[k] / testable:.2f}%")
    worst_fault = 100.0 * detected.min() / faults
    mean_fault = 100.0 * detected.mean() / faults
    worst = 100.0 * detected.min() / testable
    mean = 100.0 * detected.mean() / testable
    # Normal approximation of the sampling error of the worst instance's coverage
    margin = 0.0
    if faults < total:
        share = worst / 100.0
        margin = 196.0 * np.sqrt(share * (1.0 - share) / faults * (1.0 - faults / total))
    print(f"stuck-at: {os.path.basename(args.netlist)} fault coverage mean {mean_fault:.2f}%, "
          f"worst {worst_fault:.2f}%, {faults} of {total} faults")
    print(f"stuck-at: {os.path.basename(args.netlist)} test coverage mean {mean:.2f}%, "
          f"worst {worst:.2f}% (+/- {margin:.2f}% at 95% confidence), {testable} faults "
          f"without the {len(redundant)} redundant ones, target {args.target:.1f}%")
    if clock_faults:
        print(f"stuck-at: {len(clock_faults)} of the {faults} faults sit on the clock tree; "
              f"detected through the flip-flops behind them, worst {clock_detected.min()}, "
              f"mean {clock_detected.mean():.1f}")
    return 0 if worst >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
