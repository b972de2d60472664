Oconto-NVMe
===========

Oconto-NVMe is the hardware command and data path of an NVMe SSD controller.
It serves 64 controllers (one physical function and 63 virtual functions),
1,024 I/O queue pairs, 1,024 MSI-X vectors, 256 namespaces and 4,096
commands in flight, on a 256-bit data path at 533 MHz.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Document
     - Contents
   * - :doc:`interface`
     - ports, BAR0 registers, message formats, statuses, resets and ordering
       rules, as seen at the top level
   * - :doc:`microarchitecture`
     - units, internal channels and their conventions
   * - :doc:`design_review`
     - faults found in the architecture plan and their fixes and tests
   * - :doc:`protocol_models`
     - the Murphi models of the doorbell, fetch and completion protocols
   * - :doc:`test_plan`
     - the cover points that the test suite must reach
   * - :doc:`formal`
     - the SymbiYosys proofs of completion and interrupt ordering, their
       assumptions and results
   * - :doc:`formal_fetch`
     - the SymbiYosys proofs of command accounting and bounded service

.. toctree::
   :hidden:

   interface
   microarchitecture
   design_review
   protocol_models
   test_plan
   formal
   formal_fetch
