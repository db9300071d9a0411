// NI request bundle

  // Build the request bundle that an NI output register holds beside its flit
  function automatic logic [`YNK_NQ_W-1:0] ni_bundle(input logic [`YNK_RF_CTRL_W-1:0] ctrl);
    ni_bundle = '0;
    ni_bundle[`YNK_NQ_CLS] = 5'd1 << ctrl[`YNK_RF_CLS];
    ni_bundle[`YNK_NQ_PORT] = 6'd1 << ctrl[`YNK_RF_LA_PORT];
    ni_bundle[`YNK_NQ_HEAD] = ctrl[`YNK_RF_HEAD];
    ni_bundle[`YNK_NQ_TAIL] = ctrl[`YNK_RF_TAIL];
    ni_bundle[`YNK_NQ_BCAST] = ctrl[`YNK_RF_BCAST];
  endfunction
