; One XY pulse, one flux pulse and one measurement of qubit 0
        QMASK   m0, 0x0001
        QBUNDLE 1, wait 0
          Y90   m0
        QBUNDLE 1, wait 32
          CZ    m0
        QBUNDLE 1, wait 64
          MEAS  m0
        FMR     r1, q0
        SW      r1, 0(r0)
        SW      r1, 4(r0)
        HALT
