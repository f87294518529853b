# Known issues

- top_e2e: the chain from frame sync to the demapper (fsc, seq, spad, mxe, pp) is not yet wired in `pkd_top`, so the first bank load never reports a result and the test stops there.
