# Known issues

- top_e2e: the chain from frame sync to the demapper (fsc, seq, spad, mxe, pp) is not yet wired in `pkd_top`, so the first bank load never reports a result and the test stops there.
- mf_model_corner: a block with input samples of -32768 and 32767 at butterfly partners (stimulus: the full-scale source of mf_model with -32768 in it) gives the forward butterfly (u - v + 1) >> 1 = 32768, which the filter design section says cannot overflow; the RTL wraps it to -32768, so block 14 of the small build leaves -9580 + 9610j where the model gives 1216 + 12799j; the arithmetic rule or the RTL must change (saturate the butterfly, or state that the input must stay above -32768).
