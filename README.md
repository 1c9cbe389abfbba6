# Ishikawa-PKA

Ishikawa-PKA is an elliptic-curve public-key engine for short Weierstrass
curves over prime fields of 160 to 521 bits. Curve parameters are loaded at
run time into one of 16 contexts. Software submits 64-byte descriptors on up
to eight rings in host memory, and the engine runs up to 16 jobs at once on
four Montgomery multiplier lanes, writing a completion record per descriptor
in ring order. This repository holds build V (ECDSA verification and the raw
field and point commands) in Verilog-2005, with a SystemVerilog testbench,
bound checkers and an OpenSSL reference model.

```
 s_axil --> isk_regs --> isk_ring --(slot, descriptor)--> isk_seq --+-- MUL --> isk_mmul (4 lanes)
               | irq[7:0]    |                             |        +-- ALU --> isk_alu
               |             v                             |        +-- AUX --> isk_dma, isk_ctx,
 m_axi <-------+-------> isk_dma <------ operands -------> |                    isk_pre, isk_scal
                                           isk_opm (16 slots x 32 registers x 576 bits, 4 banks)
```

## Documents

- `doc/interface.rst`: ports, registers, rings, descriptors, operations,
  status codes, ordering and reset, as software and an integrator see them.
- `doc/microarchitecture.rst`: the units and the protocols between them.
- `doc/microcode.rst`: the micro-op assembly language and the programs.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/isk_regs.h`: the register header for software.

## Building and testing

You need Verilator 5, Yosys with read_slang, slang, SymbiYosys, Python 3 and
OpenSSL 3 with its headers (Debian's libssl-dev). The test command is:

    make -j"$(nproc)" lint test elab  # test command

`make lint` runs Verilator -Wall and slang on each build, `make test` runs
every unit and top-level test on fixed seeds and prints the totals, and
`make elab` elaborates each build in Yosys and rejects latches, combinational
loops and undriven or multiply driven nets. `make perf` measures cycles per
verification, and `make syn-lane` synthesizes one multiplier lane with the
OpenROAD flow.

## Measured results

## Known issues
