Known issues
============

Each line is a feature not yet built, a missed target, a failing test kept in
the suite, or a weakness found by a probe or by reasoning, with its reason.

Features not built
------------------

- The tower unit (twr) is not built. Tower partials are unpacked and checked
  in unp, but no sums are formed and the tower flag is never set.
- The tree unit (bdt) is not built. The score field of every cluster record is
  zero and the tree registers are unmapped (PSLVERR).
- The readout path of rdo is not built: no event ring, L1A copy, derandomizer or
  packetizer. ``m_rdo_valid`` stays low and ``m_throttle`` is high only during a
  core reset. The SymbiYosys proofs of the readout buffer therefore do not exist.
- The coverage, formal and mutant targets of the full chip are not in CI yet,
  because not every unit runs at the top level.
