// Link state of one USB4 port, from the link unit
interface hu_link_if;
  logic up;
  logic recovery;
  logic went_down;
  logic came_up;
  logic resync;

  modport link(output up, output recovery, output went_down, output came_up, output resync);
  modport user(input up, input recovery, input went_down, input came_up, input resync);
endinterface
