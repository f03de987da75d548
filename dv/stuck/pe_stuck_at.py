#!/usr/bin/env python3
"""Stuck-at coverage of the self-test on the PE netlist"""
import argparse
import multiprocessing
import os
import sys

import numpy as np
from kyupy import logic, verilog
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
AOI22x1_ASAP7_75t_R input(A1,A2,B1,B2) output(Y) Y=AOI22(A1,A2,B1,B2) ;
DFFHQNx{1,2,3}_ASAP7_75t_R input(D,CLK) output(QN) q=DFF(D,CLK) QN=INV1(q) ;
FAx1_ASAP7_75t_R input(A,B,CI) output(CON,SN) p=XOR2(A,B) SN=XNOR2(p,CI) g=AND2(p,CI) c=AO21(A,B,g) CON=INV1(c) ;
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

# Input ports in the order of the capture file, with their widths
PORTS = [("i_act", 12), ("i_wgt", 8), ("i_drain", 33)]


def read_vectors(path):
    """Return the reset column and the per-PE input words of every captured cycle."""
    resets = []
    words = []
    pes = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                if line.startswith("# PEs"):
                    pes = line.split()[2:]
                continue
            fields = line.split()
            resets.append(0 if fields[0] in ("0", "x") else 1)
            values = [int(f.replace("x", "0").replace("z", "0"), 16) for f in fields[1:]]
            words.append(values)
    if pes is None or not words:
        sys.exit("stuck-at: no PE vectors in " + path)
    return np.array(resets, dtype=np.uint8), np.array(words, dtype=np.uint64), pes


def bits_of(value, width):
    return [(int(value) >> b) & 1 for b in range(width)]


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
    args = parser.parse_args()

    # The parser takes no dollar signs in plain names, which synthesis leaves in register names
    with open(args.netlist) as handle:
        text = handle.read().replace("$", "_")
    circuit = verilog.parse(text, tlib=ASAP7, branchforks=True)
    circuit.resolve_tlib_cells(ASAP7)
    resets, words, pes = read_vectors(args.vectors)
    cycles, columns = words.shape
    count = len(pes)
    print(f"stuck-at: {args.netlist}, {len(circuit.cells)} cells after mapping, "
          f"{cycles} cycles of {count} PEs")

    sim = LogicSim2V(circuit, sims=count)
    io_names = [n.name for n in circuit.io_nodes]
    s_index = {name: i for i, name in enumerate(io_names)}

    # Map every input bit and the reset to its port position
    pi_pos = []
    for name, width in PORTS:
        for b in range(width):
            pi_pos.append(s_index[f"{name}[{b}]"])
    reset_pos = s_index["i_rst_n"]
    clock_pos = s_index["i_clk"]
    pippi = list(sim.pippi_s_locs)
    pi_rows = [pippi.index(p) for p in pi_pos + [reset_pos, clock_pos]]
    pi_c_locs = np.array([sim.pippi_c_locs[r] for r in pi_rows])
    po_c_locs = np.array([sim.poppo_c_locs[i] for i, s in enumerate(sim.poppo_s_locs)
                          if s < len(io_names)])

    # Build the input values of every cycle in the simulator's bit-parallel format
    stimulus = np.zeros((cycles, len(pi_rows), 1, sim.c.shape[-1]), dtype=np.uint8)
    width = sum(w for _, w in PORTS)
    for t in range(cycles):
        mv = np.zeros((len(pi_rows), count), dtype=np.uint8)
        for k in range(count):
            bits = []
            for (name, w), value in zip(PORTS, words[t, 3 * k:3 * k + 3]):
                bits += bits_of(value, w)
            mv[:width, k] = np.array(bits, dtype=np.uint8) * logic.ONE
            mv[width, k] = resets[t] * logic.ONE
        stimulus[t] = logic.mv_to_bp(mv)[:, :1, :]

    def run(fault_line=-1, fault_model=2, reference=None):
        """Simulate the pass and return the outputs per cycle, or the PEs whose outputs differ."""
        sim.c[...] = 0
        seen = np.zeros(sim.c.shape[-1], dtype=np.uint8)
        outputs = [] if reference is None else None
        for t in range(cycles):
            sim.c[pi_c_locs] = stimulus[t]
            sim.c_prop(fault_line=fault_line, fault_model=fault_model)
            now = sim.c[po_c_locs, 0, :]
            if reference is None:
                outputs.append(now.copy())
            else:
                seen |= np.bitwise_or.reduce(now ^ reference[t], axis=0)
                if (seen[0] & full) == full:
                    break
            sim.c_ppo_to_ppi()
        return outputs if reference is None else seen

    full = (1 << count) - 1
    good = run()
    fault_list = [(line.index, model) for line in circuit.lines for model in (0, 1)]
    total = len(fault_list)
    if 0 < args.sample < total:
        rng = np.random.default_rng(args.seed)
        fault_list = [fault_list[i] for i in sorted(rng.choice(total, args.sample, replace=False))]
    faults = len(fault_list)
    print(f"stuck-at: {faults} of {total} stuck-at faults simulated, seed {args.seed}", flush=True)

    def simulate(chunk):
        """Return the detections per PE of both stuck-at faults on each line of a chunk."""
        found = np.zeros(count, dtype=np.int64)
        for line, model in chunk:
            mask = int(run(fault_line=line, fault_model=model, reference=good)[0]) & full
            for k in range(count):
                found[k] += (mask >> k) & 1
        return found

    # Share the lines out over worker processes, which inherit the simulator by fork
    global WORKER
    WORKER = simulate
    parts = args.workers * 8
    chunks = [fault_list[i::parts] for i in range(parts)]
    detected = np.zeros(count, dtype=np.int64)
    with multiprocessing.get_context("fork").Pool(args.workers) as pool:
        for done, found in enumerate(pool.imap_unordered(run_chunk, chunks), start=1):
            detected += found
            print(f"stuck-at: {done} of {len(chunks)} parts of the fault list simulated", flush=True)

    print("stuck-at: coverage per sampled PE (row,column): detected of faults")
    for k in range(count):
        print(f"  PE {pes[k]}: {detected[k]} of {faults}, {100.0 * detected[k] / faults:.2f}%")
    worst = 100.0 * detected.min() / faults
    mean = 100.0 * detected.mean() / faults
    # Normal approximation of the sampling error of the worst PE's coverage
    margin = 0.0
    if faults < total:
        share = worst / 100.0
        margin = 196.0 * np.sqrt(share * (1.0 - share) / faults * (1.0 - faults / total))
    print(f"stuck-at: mean {mean:.2f}%, worst {worst:.2f}% (+/- {margin:.2f}% at 95% confidence), "
          f"target {args.target:.1f}%")
    return 0 if worst >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
