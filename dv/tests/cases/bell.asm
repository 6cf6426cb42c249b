; Bell state on qubits 0 and 1, then both measured and fetched
        QMASK   m0, 0x0001
        QMASK   m1, 0x0002
        QBUNDLE 1, wait 0
          H     m0
        QBUNDLE 1, wait 32
          YM90  m1
        QBUNDLE 1, wait 32
          CZ    m0
        QBUNDLE 1, wait 64
          Y90   m1
        QBUNDLE 2, wait 32
          MEAS  m0
          MEAS  m1
        FMR     r1, q0
        FMR     r2, q1
        SW      r1, 0(r0)
        SW      r2, 4(r0)
        HALT
