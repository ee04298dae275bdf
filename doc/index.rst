Coreopsis-PSN
=============

Coreopsis-PSN is a packetized scan network that carries compressed scan data between one stream source and up to 24 cores over a shared 32-bit stream. Each core's node takes its own bits out of a repeating payload frame and writes its responses back into the same positions, and a tile controller per core isolates the tile before any scan activity.

The field test scheduler (``cpn_sched_top``) is a companion block of its own. It runs the network's tests on idle tiles in the field by streaming stored packet images from flash into the network and checking each tile's result through the network's registers. Its chapters start at Field test scheduler interface.

.. toctree::
   :maxdepth: 2

   stream
   core_streams
   epoch
   node
   core_slice
   lbist
   diagnosis
   tile_control
   bus_port
   registers
   tap
   clocks_resets
   interface
   budgets
   layout
   verification
   protocol_models
   formal
   node_tb
   seq_tb
   apb_tb
   tap_tb
   pattern_tool
   sched_interface
   sched_units
   sched_verification
   sched_integration
   design_review
   known_issues
