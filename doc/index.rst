Abacus-HCE specification
========================

.. toctree::
   :maxdepth: 2

   architecture
   programming
   software
   registers
   interfaces
   axi
   integration
   units/index
   testplan
