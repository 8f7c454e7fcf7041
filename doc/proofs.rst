Proofs
======

We prove a few properties of the control units with SymbiYosys, at sizes
small enough for the solvers, on behaviour that random simulation reaches
rarely: single delivery, exclusive ownership of a line or slot, ordering, and
progress within a bound. Each harness in ``dv/formal`` instantiates one unit
with a reduced configuration and keeps a shadow model of every slot or miss
register. What the neighbouring units, the shader and the memory may do is
stated as assumptions taken from the interface specification. The properties
are shadow counters and one-expression assertions, because the proof front
end reads no SVA implications or sequences. The same rules are written as
concurrent assertions at the end of each unit, where they run in every
simulation with assertions on.

``make formal`` runs every task of the table below, four at a time, each with
a limit of 600 s. A task passes only when the engine proves every assertion,
or reaches every cover point in a cover task. A counterexample, an undecided
result, a tool error or the time limit fails the target. The last line counts
the tasks that passed and failed.

Reductions
----------

- Payload fields that only pass through a unit (hit and candidate fields, log
  detail, line data) are tied to zero, and every register without a reset
  starts at zero. The front end then removes the data storage, which leaves a
  few hundred state bits. Control state is reset as in the design.
- Slot, register and line numbers take a few values, enough for two requests
  to meet on one slot, register or line. The return unit and the scheduler
  run with 2 slots and the miss registers with 2 registers and 4 lines,
  because the first runs with 4 slots and 4 registers did not finish within
  the limit.
- Progress tasks hold every ready input of the environment high and check a
  cycle bound. The other tasks leave every ready input free.
- Each harness has a cover task that reaches, within 40 cycles, the events
  its assumptions could wrongly exclude (a resume command, a retired ray's
  response, a free, a dropped stale resume, a dropped resume refused twice by
  error responses, an error burst, a pick after several others).

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 36 12 14 10 14 14

   * - Property
     - Harness, task
     - Sizes
     - Engine
     - Result
     - Depth
   * - A response of a ray answers the one message outstanding for its slot,
       with its kind. A retired ray gets one final response, in order. A slot
       is freed once, after its final response.
     - ``return`` ``responses``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - Every outstanding response, free and resume command leaves within 24
       cycles when the shader and traversal never stall, with rays retired at
       intake in any cycle.
     - ``return`` ``progress``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - A command leaves only for a resume that quoted the waiting handle in
       the cycle it was accepted, early resumes included.
     - ``return`` ``resume``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - The same, for resumes that do not quote the number of the slot's next
       candidate (stale handles, second commands, other slots), without
       retired rays.
     - ``return`` ``resume_stale``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - A resume that is to be dropped is held at the check stage at most two
       cycles in a row, whatever the shader, intake and traversal do. Every
       return task checks it, and this one leaves every ready input free.
     - ``return`` ``responses``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - Every pick is of a pushed slot and carries its request, so a slot is
       picked once per push. A pushed slot is picked within the starvation
       bound (four picks for each slot, plus 24).
     - ``sched`` ``order``
     - 2 slots, starvation period 4
     - abc pdr
     - proved
     - unbounded
   * - A pushed slot is picked within 48 cycles when the fetch unit never
       stalls.
     - ``sched`` ``progress``
     - 2 slots
     - abc pdr
     - proved
     - unbounded
   * - The CAM reports exactly the register that still holds a line, or the
       same half of an instance record line. A
       register is allocated again only after its burst, error or not, has
       ended at its last beat and its replay has released it. The free count
       equals the free registers. One read request leaves for each
       allocation, with its line and half. A replay starts once per fill, after the
       last beat, with the burst's error and waiter flags.
     - ``mshr`` ``order``
     - 2 registers, 4 lines
     - abc pdr
     - proved
     - unbounded
   * - A read request leaves within 8 cycles of its allocation and a replay
       starts within 8 cycles of its last beat, when memory and replay never
       stall.
     - ``mshr`` ``progress``
     - 2 registers
     - abc pdr
     - proved
     - unbounded

``make formal`` passes 10 of the 11 tasks and takes 4 minutes with four
tasks at a time.

Not covered
-----------

- The fetch unit as a whole (waiter lists, tags, replay and the credits to
  the pipes) and the stack manager (fill after the spill's write response,
  no entry lost or duplicated) have no proof. Their concurrent assertions run
  in simulation only.
- The miss-register harness models the replay side as the fetch unit is
  specified to drive it. It does not prove that the fetch unit drives it so.

Mutant equivalence
------------------

Two rows of the mutant table survived their tests and were waived as
unobservable. Each was put to eqy, the mutated copy against the original RTL,
comparing the unit from its ports (``dv/mutants/prove_equivalent.sh`` with the
configuration in ``dv/mutants/eqy``). ``make mutants`` accepts a waiver that
claims equivalence only when that proof passes in the same run.

- The wide subtract's carry mutant (m23) is not equivalent. The mutated
  carry also differs in a subtraction whose far sum loses its leading bit
  while bits remain below the low rounding position. The operands
  p = 0x076DC00000000001 and q = 0x0774801000000000 give 0x800003F5 against
  0x800003F4 from the reference. The wide subtract test applies this vector
  and kills the mutant, so the row is no longer waived.
- The PSLVERR reset mutant (m24) is not equivalent either. PSLVERR differs
  while reset is asserted and until the first transfer. The eqy run on the
  control unit did not finish within 10 minutes. The interface specification
  now gives PSLVERR's value from reset to the first transfer, the control unit
  test checks it in reset, and the mutant is killed, so the row is no longer
  waived.
