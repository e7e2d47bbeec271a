Friarbird-IOCB
==============

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   protocol_models
   test_plan
