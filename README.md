# Exuma-RTU

Exuma-RTU is a two-level ray-tracing traversal unit for one shader cluster. It
keeps 256 rays in flight over four-wide FP32 BVH nodes, tests one node and two
triangles a cycle, and moves rays into instance space with a 3x4 transform
while the world ray stays stored for an exact restore. One clock, 384 MHz on
ASAP7. The RTL is SystemVerilog in `rtl/`.

Test command: `make ci`

```
                 ray requests           resume            responses
                      |                   |                   ^
                      v                   v                   |
  APB4 ---> ctrl   intake ----------> trav <----------- return
             |        |  world ray   ^ |  \  done/cand    ^   |
             | regs   v              | |   `------------'   | hit record
             |     raystore <--------|-+--- hit commits     |
             |        ^ ray record   | |                    |
             |        |              | v push / pop         |
             |        |      results | stack                |
             v        |              |                      |
          sched ---> fetch ----> box / tri / xform ---------'
           ^ picks    |  \         (fixed-latency FP pipes,
           |          |   `-> data RAM, tags, 128 miss registers
           `-- ready  v           fill buffer, replay
             (trav)  mem_port ----> AXI4 master (256-bit) ---> L2
```

## Features

- Ray intake screens NaN and infinite origins and directions, zero
  directions, bad intervals, contradictory flags and zero masks, and retires
  bad rays at once with their status. It computes the reciprocal direction
  correctly rounded and the shear constants of the watertight triangle test.
- The scheduler picks one ready ray a cycle by age class, with an express lane
  for BLAS entry and exit and a starvation slot every 16th pick.
- The node cache holds 32 KB in four ways of 128-byte lines, with 128 miss
  registers that merge same-line misses, out-of-order AXI IDs, replay of
  filled lines to every waiter, and a window check before any request.
- The box pipeline tests four children a cycle in an extended format that
  neither overflows nor underflows, widens each interval by 2^-20 and sorts hit
  children by entry distance.
- The triangle pipeline runs two watertight testers a cycle, recomputes any
  edge function that comes out exactly zero, and handles culling, opacity
  flags and in-order resolution of a line's two triangles.
- The instance transform applies the mask test, rejects singular or NaN
  matrices, and computes the object ray and its constants.
- Traversal control commits hits, hands non-opaque and procedural candidates
  to the shader, and ends rays on visit limit, window, nested instance, AXI
  error and stack overflow without affecting other rays.
- APB4 registers for the window, visit limit, error counters, error log and
  performance counters.

The interface is specified in `doc/interface.rst`. The design review table is
`doc/design_review.rst` and the protocol models are described in
`doc/protocol_models.rst`. Tool versions and which tool runs each step are in
`tools/README.rst`.

## Make targets

| target | what it runs |
| --- | --- |
| `lint` | Verilator -Wall and slang on the shipped file list |
| `test` | every unit test and the top-level tests, closing with `N passed, M failed` |
| `elab` | structural checks: no latch, loop, undriven or multiply driven net |
| `mutants` | the active rows of the mutant table, each against its test |
| `model` | the Murphi protocol models (outside CI) |
| `synth` | synthesis and timing at the slow corner (outside CI) |
| `ci` | lint, test, elab and mutants |

## Measured results

Filled in below from the runs that measured them.

## Known issues

See the list below. Each line names the case and the reason.
