# Known issues

- regs_basic: `s_axil_awready`, `wready` and `arready` are high while `rst_n` is low, against the Reset section of the interface specification (ready outputs low in reset).
- regs_basic: undefined bits of the `fe` and `dec` configuration words read back as written and reach `reg_fe_cfg` and `reg_dec_cfg` (for example 0x7922E4FF written to 0x0200 reads 0x7922E4FF, expected 0x0022640F), against the register map rule that undefined bits read zero.
- regs_basic: eight back-to-back single writes take 39 clocks and eight reads 47, against one transfer every two clocks in the register map section.
