Oujda-VLSU
==========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   units
   design_review
   protocol_model
   test_plan
   formal
   coverage
   mutants
   synthesis
