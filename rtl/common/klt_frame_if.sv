// Frame control between the sequencer and a pixel unit

interface klt_frame_if;
  logic flush;
  logic idle;

  modport ctrl(output flush, input idle);
  modport unit(input flush, output idle);
endinterface
