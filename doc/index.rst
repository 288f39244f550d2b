Billow-CI
=========

Billow-CI is the sound processor of a 24-electrode cochlear implant. It turns two PDM
microphones and an I2S stream into a CRC-protected Manchester link to the implant, and
a host configures it over APB4. :doc:`design` explains how the block works and
:doc:`interface` specifies everything seen at its ports and registers. The findings of
the design reviews are kept in :doc:`design_review`, :doc:`verification` describes the
top-level tests, and :doc:`protocol` the model checking of the link protocol, the map
swap and the binaural link. Each unit has a bit-true description of its own.

.. toctree::
   :maxdepth: 2

   design
   interface
   design_review
   verification
   protocol
   formal
   signoff
   mutants
   units/audio
   units/canceller
   units/filterbank
   units/frame
   units/link
   units/binaural
   units/acoustic
   units/receiver
   units/control
   units/library
