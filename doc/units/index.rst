Unit microarchitecture
======================

.. toctree::
   :maxdepth: 1
   :glob:

   *
