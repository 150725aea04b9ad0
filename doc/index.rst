Berezina-ATTN
=============

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   scheduler
   compute
   ordering_model
   design_review
   testplan
