#!/usr/bin/env python3
"""Stuck-at coverage of the self-test on a synthesized netlist"""
import argparse
import multiprocessing
import os
import sys

import numpy as np
from kyupy import logic, verilog
import numba
from kyupy.logic_sim import LogicSim2V, c_prop_2v_cpu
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


@numba.njit(cache=True)
def run_pass(ops, c_locs, c, stimulus, pi_locs, ppi_locs, ppo_locs, po_locs, good, fault_line,
             fault_model, mask, full):
    """Simulate every vector with one fault and return the instances whose outputs differ."""
    c[...] = 0
    seen = np.zeros(c.shape[-1], dtype=np.uint8)
    for t in range(stimulus.shape[0]):
        for r in range(pi_locs.shape[0]):
            c[pi_locs[r]] = stimulus[t, r]
        c_prop_2v_cpu(ops, c_locs, c, fault_line, mask, fault_model)
        for r in range(po_locs.shape[0]):
            seen |= c[po_locs[r], 0] ^ good[t, r]
        done = True
        for b in range(seen.shape[0]):
            if (seen[b] & full[b]) != full[b]:
                done = False
        if done:
            break
        state = np.empty((ppo_locs.shape[0], c.shape[-1]), dtype=np.uint8)
        for r in range(ppo_locs.shape[0]):
            state[r] = c[ppo_locs[r], 0]
        for r in range(ppi_locs.shape[0]):
            c[ppi_locs[r], 0] = state[r]
    return seen


@numba.njit(cache=True)
def good_pass(ops, c_locs, c, stimulus, pi_locs, ppi_locs, ppo_locs, po_locs, mask):
    """Simulate every vector without a fault and return the outputs of each."""
    c[...] = 0
    good = np.zeros((stimulus.shape[0], po_locs.shape[0], c.shape[-1]), dtype=np.uint8)
    for t in range(stimulus.shape[0]):
        for r in range(pi_locs.shape[0]):
            c[pi_locs[r]] = stimulus[t, r]
        c_prop_2v_cpu(ops, c_locs, c, -1, mask, 2)
        for r in range(po_locs.shape[0]):
            good[t, r] = c[po_locs[r], 0]
        state = np.empty((ppo_locs.shape[0], c.shape[-1]), dtype=np.uint8)
        for r in range(ppo_locs.shape[0]):
            state[r] = c[ppo_locs[r], 0]
        for r in range(ppi_locs.shape[0]):
            c[ppi_locs[r], 0] = state[r]
    return good


WORKER = None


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

    # Build the input values of every vector in the simulator's bit-parallel format
    nbytes = sim.c.shape[-1]
    stimulus = np.zeros((vectors, len(pi_rows), 1, nbytes), dtype=np.uint8)
    for t in range(vectors):
        mv = np.zeros((len(pi_rows), count), dtype=np.uint8)
        for k in range(count):
            bits = []
            for (name, width), value in zip(ports, words[t, len(ports) * k:len(ports) * (k + 1)]):
                bits += bits_of(value, width)
            mv[:, k] = np.array(bits, dtype=np.uint8) * logic.ONE
        stimulus[t] = logic.mv_to_bp(mv)[:, :1, :]

    full = np.zeros(nbytes, dtype=np.uint8)
    for k in range(count):
        full[k // 8] |= 1 << (k % 8)
    mask = np.full(nbytes, 255, dtype=np.uint8)
    good = good_pass(sim.ops, sim.c_locs, sim.c, stimulus, pi_locs, ppi_locs, ppo_locs, po_locs,
                     mask)

    # Compile the faulty run once here, so that the workers inherit it
    run_pass(sim.ops, sim.c_locs, sim.c, stimulus[:1], pi_locs, ppi_locs, ppo_locs, po_locs, good,
             -1, 0, mask, full)

    fault_list = [(line.index, model) for line in circuit.lines for model in (0, 1)]
    total = len(fault_list)
    if 0 < args.sample < total:
        rng = np.random.default_rng(args.seed)
        fault_list = [fault_list[i] for i in sorted(rng.choice(total, args.sample, replace=False))]
    faults = len(fault_list)
    print(f"stuck-at: {faults} of {total} stuck-at faults simulated"
          + (f", seed {args.seed}" if faults < total else ""), flush=True)

    # Find the clock tree, whose faults the simulator neither injects nor models
    clock = set()
    for line in circuit.lines:
        if line.driver.name == "i_clk" or line.driver.name.startswith("i_clk~"):
            clock.add(line.index)
    clock_faults = sum(1 for line, _ in fault_list if line in clock)

    def simulate(chunk):
        """Return the detections per instance and the faults no instance detects."""
        found = np.zeros(count, dtype=np.int64)
        missed = []
        for line, model in chunk:
            if line in clock:
                missed.append((line, model))
                continue
            seen = run_pass(sim.ops, sim.c_locs, sim.c, stimulus, pi_locs, ppi_locs, ppo_locs,
                            po_locs, good, line, model, mask, full)
            hits = 0
            for k in range(count):
                hit = (int(seen[k // 8]) >> (k % 8)) & 1
                found[k] += hit
                hits += hit
            if hits == 0:
                missed.append((line, model))
        return found, missed

    # Share the lines out over worker processes, which inherit the simulator by fork
    global WORKER
    WORKER = simulate
    parts = args.workers * 8
    chunks = [fault_list[i::parts] for i in range(parts)]
    detected = np.zeros(count, dtype=np.int64)
    undetected = []
    with multiprocessing.get_context("fork").Pool(args.workers) as pool:
        for done, (found, missed) in enumerate(pool.imap_unordered(run_chunk, chunks), start=1):
            detected += found
            undetected += missed
            print(f"stuck-at: {done} of {len(chunks)} parts of the fault list simulated", flush=True)

    if args.undetected:
        with open(args.undetected, "w") as handle:
            for line, model in sorted(undetected):
                item = circuit.lines[line]
                handle.write(f"{item.driver.name} {item.driver.kind} -> {item.reader.name} "
                             f"{item.reader.kind} stuck-at-{model}\n")
        print(f"stuck-at: {len(undetected)} faults that no instance detects written to {args.undetected}")

    print("stuck-at: coverage per instance: detected of faults")
    for k in range(count):
        print(f"  {names[k]}: {detected[k]} of {faults}, {100.0 * detected[k] / faults:.2f}%")
    worst = 100.0 * detected.min() / faults
    mean = 100.0 * detected.mean() / faults
    # Normal approximation of the sampling error of the worst instance's coverage
    margin = 0.0
    if faults < total:
        share = worst / 100.0
        margin = 196.0 * np.sqrt(share * (1.0 - share) / faults * (1.0 - faults / total))
    print(f"stuck-at: {os.path.basename(args.netlist)} mean {mean:.2f}%, worst {worst:.2f}% "
          f"(+/- {margin:.2f}% at 95% confidence), {faults} of {total} faults, "
          f"target {args.target:.1f}%")
    # Report the share of the faults off the clock tree too, which is not the measured figure
    if clock_faults:
        rest = faults - clock_faults
        print(f"stuck-at: {clock_faults} of the {faults} faults sit on the clock tree and count as "
              f"undetected; over the other {rest}, mean {100.0 * detected.mean() / rest:.2f}%, "
              f"worst {100.0 * detected.min() / rest:.2f}%")
    return 0 if worst >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
