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
#define ENC_CSR_MTINST              0x34A
#define ENC_CSR_MTVAL2              0x34B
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

/* Hypervisor CSRs */
#define ENC_CSR_HSTATUS             0x600
#define ENC_CSR_HEDELEG             0x602
#define ENC_CSR_HIDELEG             0x603
#define ENC_CSR_HIE                 0x604
#define ENC_CSR_HTIMEDELTA          0x605
#define ENC_CSR_HCOUNTEREN          0x606
#define ENC_CSR_HGEIE               0x607
#define ENC_CSR_HENVCFG             0x60A
#define ENC_CSR_HTVAL               0x643
#define ENC_CSR_HIP                 0x644
#define ENC_CSR_HVIP                0x645
#define ENC_CSR_HTINST              0x64A
#define ENC_CSR_HGATP               0x680
#define ENC_CSR_HGEIP               0xE12

/* VS CSRs, reached through the supervisor addresses in V=1 */
#define ENC_CSR_VSSTATUS            0x200
#define ENC_CSR_VSIE                0x204
#define ENC_CSR_VSTVEC              0x205
#define ENC_CSR_VSSCRATCH           0x240
#define ENC_CSR_VSEPC               0x241
#define ENC_CSR_VSCAUSE             0x242
#define ENC_CSR_VSTVAL              0x243
#define ENC_CSR_VSIP                0x244
#define ENC_CSR_VSATP               0x280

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

/* mstatus fields of the hypervisor extension */
#define ENC_MSTATUS_GVA             (1UL << 38)
#define ENC_MSTATUS_MPV             (1UL << 39)

/* hstatus fields; VSXL reads 2 and VGEIN reads zero */
#define ENC_HSTATUS_GVA             (1UL << 6)
#define ENC_HSTATUS_SPV             (1UL << 7)
#define ENC_HSTATUS_SPVP            (1UL << 8)
#define ENC_HSTATUS_HU              (1UL << 9)
#define ENC_HSTATUS_VTVM            (1UL << 20)
#define ENC_HSTATUS_VTW             (1UL << 21)
#define ENC_HSTATUS_VTSR            (1UL << 22)
#define ENC_HSTATUS_VSXL_SHIFT      32

/* Writable bits of the delegation registers */
#define ENC_MEDELEG_MASK            0xFCB7FEUL
#define ENC_HEDELEG_MASK            0x0CB1FFUL
#define ENC_MIDELEG_MASK            0x000222UL
#define ENC_MIDELEG_FIXED           0x001444UL  /* VS and SGEI bits, read as one */
#define ENC_HIDELEG_MASK            0x000444UL

/* VS-level interrupts: hvip, hip, hie and mip bits */
#define ENC_IRQ_VSSI                2
#define ENC_IRQ_VSTI                6
#define ENC_IRQ_VSEI                10
#define ENC_IRQ_SGEI                12
#define ENC_MIP_VSSIP               (1UL << ENC_IRQ_VSSI)
#define ENC_MIP_VSTIP               (1UL << ENC_IRQ_VSTI)
#define ENC_MIP_VSEIP               (1UL << ENC_IRQ_VSEI)

/* Causes of the hypervisor extension */
#define ENC_CAUSE_ECALL_VS          10
#define ENC_CAUSE_FETCH_GUEST_PAGE  20
#define ENC_CAUSE_LOAD_GUEST_PAGE   21
#define ENC_CAUSE_VIRTUAL_INSTR     22
#define ENC_CAUSE_STORE_GUEST_PAGE  23

/* htinst and mtinst of a guest-page fault met on a VS-stage PTE read */
#define ENC_TINST_PTE_READ          0x3000UL

/* hgatp: modes, 14-bit VMID, PPN of a 16 KiB root */
#define ENC_HGATP_MODE_SHIFT        60
#define ENC_HGATP_MODE_BARE         0UL
#define ENC_HGATP_MODE_SV39X4       8UL
#define ENC_HGATP_MODE_SV48X4       9UL
#define ENC_HGATP_VMID_SHIFT        44
#define ENC_HGATP_VMID_MASK         0x3FFFUL

/* Memory map */
#define ENC_IO_LIMIT                0x80000000UL

#endif /* ENC_CSR_H */
