Known issues
============

Each entry is a missed target, a failing test or a feature not yet
built, with the reason. An entry leaves the list when its issue is
fixed and its test passes.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The targets have not been measured yet.
     - The whole block has only just been assembled, and the top-level
       tests that measure the targets have not yet produced a recorded
       figure.
   * - Five model cases have no directed test yet.
     - The held-back head starving the mask, the waiting link keeping
       its tail, the turn event when the head moves to a passed thread,
       the turn handed to a thread that passes in the same cycle, and
       the query leaving out released threads have no directed test.
       Random tests may reach them, but nothing shows that they do.
   * - The Murphi pipeline model follows the planned release timing, not
       the RTL's.
     - The RTL adds a cycle to the mask path of the release engine,
       uses a short query for chain successors and starts the re-tag
       hold a cycle later. It also applies the chain limit and the
       priority of expiries differently. The ordering decisions are the
       same, but the model does not check the RTL's timing until it is
       aligned with the tracker chapter.
