Fulton-DSP
==========

.. toctree::
   :maxdepth: 2

   interface
   datapath
   design_review
   test_plan
   known_issues
