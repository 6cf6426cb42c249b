; Active reset of qubits 0 to 3. Qubit 0 is measured once more first, so the
; own-qubit condition expects two different counts on one line. The Y90
; pulses are staggered so that line 0 never saturates.
        QMASK   m0, 0x000f
        QBUNDLE 1, wait 32
          MEAS  0x0001
        QBUNDLE 1, wait 256
          Y90   0x0001
        QBUNDLE 1, wait 32
          Y90   0x0002
        QBUNDLE 1, wait 32
          Y90   0x0004
        QBUNDLE 1, wait 32
          Y90   0x0008
        QBUNDLE 1, wait 32
          MEAS  m0
        QBUNDLE 1, wait 256
          X180  m0 if own
        QBUNDLE 1, wait 256
          MEAS  m0
        FMR     r1, q0
        FMR     r2, q1
        FMR     r3, q2
        FMR     r4, q3
        SW      r1, 0(r0)
        SW      r2, 4(r0)
        SW      r3, 8(r0)
        SW      r4, 12(r0)
        HALT
