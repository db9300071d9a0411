Yankton-NoC
===========

Yankton-NoC is a partitioned 8x8 mesh network on chip for a 64-tile cloud
processor, written in Verilog-2005 for ASAP7 at 480 MHz. The specification
chapters describe what you see at its ports and registers and how the block
routes, repartitions and recovers from faults. The unit chapters describe the
RTL of each unit, and the verification chapters how it is checked.

Specification
-------------

* `Design overview <overview.rst>`__
* `Interface <interface.rst>`__
* `Routing <routing.rst>`__
* `Reconfiguration <reconfig.rst>`__
* `Faults <faults.rst>`__

Units
-----

* `Router <router.rst>`__
* `Link layer <link.rst>`__
* `Link protocol models <link_model.rst>`__
* `Tile NI <tile_ni.rst>`__
* `Tile NI, AXI side <tile_ni_axi.rst>`__
* `Target NI <target_ni.rst>`__
* `Configuration <config.rst>`__
* `Configurator <configurator.rst>`__
* `Implementation <implementation.rst>`__

Verification
------------

* `Verification plan <verification.rst>`__
* `Top-level testbench <testbench.rst>`__
* `Formal proofs <formal.rst>`__
* `Mutants <mutants.rst>`__
* `Design review <design_review.rst>`__
* `Known issues <known_issues.rst>`__

The register header for software is ``sw/ynk_regs.h``, and
``python3 dv/tests/check_regs.py`` checks it against
``rtl/include/ynk_defs.vh``.
