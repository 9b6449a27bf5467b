/* Enceladus-CPU CSR addresses and custom register fields. */
#ifndef ENC_CSR_H
#define ENC_CSR_H

/* Custom machine CSR: dispatch-mode control */
#define ENC_CSR_MDISPCTL            0x7C0
#define ENC_MDISPCTL_SCALAR_SHIFT   0
#define ENC_MDISPCTL_SCALAR         (1UL << ENC_MDISPCTL_SCALAR_SHIFT)

/* Custom machine CSR: bus error record, cleared by any write */
#define ENC_CSR_MBUSERR             0x7C1
#define ENC_MBUSERR_VALID           (1UL << 63)
#define ENC_MBUSERR_WRITEBACK       (1UL << 62)
#define ENC_MBUSERR_PADDR_MASK      0x0000FFFFFFFFFFFFUL

/* Local interrupt of the bus error record: mip, mie and mcause code */
#define ENC_IRQ_BUS_ERR             16
#define ENC_MIP_BUS_ERR             (1UL << ENC_IRQ_BUS_ERR)

/* Machine CSRs */
#define ENC_CSR_MSTATUS             0x300
#define ENC_CSR_MISA                0x301
#define ENC_CSR_MEDELEG             0x302
#define ENC_CSR_MIDELEG             0x303
#define ENC_CSR_MIE                 0x304
#define ENC_CSR_MTVEC               0x305
#define ENC_CSR_MCOUNTEREN          0x306
#define ENC_CSR_MENVCFG             0x30A
#define ENC_CSR_MCOUNTINHIBIT       0x320
#define ENC_CSR_MSCRATCH            0x340
#define ENC_CSR_MEPC                0x341
#define ENC_CSR_MCAUSE              0x342
#define ENC_CSR_MTVAL               0x343
#define ENC_CSR_MIP                 0x344
#define ENC_CSR_PMPCFG0             0x3A0
#define ENC_CSR_PMPCFG2             0x3A2
#define ENC_CSR_PMPADDR(n)          (0x3B0 + (n))
#define ENC_CSR_MCYCLE              0xB00
#define ENC_CSR_MINSTRET            0xB02
#define ENC_CSR_MVENDORID           0xF11
#define ENC_CSR_MARCHID             0xF12
#define ENC_CSR_MIMPID              0xF13
#define ENC_CSR_MHARTID             0xF14
#define ENC_CSR_MCONFIGPTR          0xF15

/* Supervisor CSRs */
#define ENC_CSR_SSTATUS             0x100
#define ENC_CSR_SIE                 0x104
#define ENC_CSR_STVEC               0x105
#define ENC_CSR_SCOUNTEREN          0x106
#define ENC_CSR_SENVCFG             0x10A
#define ENC_CSR_SSCRATCH            0x140
#define ENC_CSR_SEPC                0x141
#define ENC_CSR_SCAUSE              0x142
#define ENC_CSR_STVAL               0x143
#define ENC_CSR_SIP                 0x144
#define ENC_CSR_SATP                0x180

/* Unprivileged CSRs */
#define ENC_CSR_FFLAGS              0x001
#define ENC_CSR_FRM                 0x002
#define ENC_CSR_FCSR                0x003
#define ENC_CSR_CYCLE               0xC00
#define ENC_CSR_TIME                0xC01
#define ENC_CSR_INSTRET             0xC02

/* satp modes */
#define ENC_SATP_MODE_SHIFT         60
#define ENC_SATP_MODE_BARE          0UL
#define ENC_SATP_MODE_SV39          8UL
#define ENC_SATP_MODE_SV48          9UL

/* Memory map */
#define ENC_IO_LIMIT                0x80000000UL

#endif /* ENC_CSR_H */
