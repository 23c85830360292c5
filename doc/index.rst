Abacus-HCE specification
========================

.. toctree::
   :maxdepth: 2

   architecture
   programming
   registers
   interfaces
   axi
   integration
   units/index
   testplan
