import "DPI-C" function int vp_pcap_open(input string path);
import "DPI-C" function int vp_pcap_word(
  input int handle,
  input longint time_ps,
  input int data,
  input int en,
  input int er
);
import "DPI-C" function string vp_pcap_message(input int handle);
import "DPI-C" function int vp_pcap_last_type(input int handle);
import "DPI-C" function int vp_pcap_last_length(input int handle);
import "DPI-C" function int vp_pcap_last_octet(
  input int handle,
  input int index
);
import "DPI-C" function longint vp_pcap_frames(input int handle);
import "DPI-C" function longint vp_pcap_errors(input int handle);
import "DPI-C" function int vp_pcap_close(input int handle);

localparam int VP_PCAP_FRAME_OK = 1;
localparam int VP_PCAP_ERROR = -1;
localparam int VP_TSHARK_SEVERITY_ERROR = 32'h0080_0000;

function automatic void vp_split_tabs(input string line, ref string fields[$]);
  int start;
  fields.delete();
  start = 0;
  for (int i = 0; i <= line.len(); i++) begin
    if (i == line.len() || line[i] == "\t" || line[i] == "\n") begin
      fields.push_back(line.substr(start, i - 1));
      start = i + 1;
      if (i < line.len() && line[i] == "\n") break;
    end
  end
endfunction

// counts the problems found, and a tshark that does not run counts as one
function automatic int vp_pcap_tshark_check(input string path, input longint frames);
  string  listing;
  string  command;
  string  line;
  string  fields   [$];
  int     fd;
  int     status;
  int     problems;
  longint decoded;

  listing = {path, ".txt"};

  // two passes let tshark pair each Sync with the Follow_Up after it
  command = $sformatf(
      {
        "tshark -2 -r %s -T fields -E separator=/t -E aggregator=/t -e frame.number ",
        "-e ptp.v2.versionptp -e ptp.v2.messagetype -e _ws.malformed ",
        "-e _ws.expert.severity > %s 2> %s.err"
      },
      path,
      listing,
      listing
  );
  status = $system(command);
  if (status != 0) begin
    $error("tshark exited with status %0d on %s", status, path);
    return 1;
  end

  fd = $fopen(listing, "r");
  if (fd == 0) begin
    $error("cannot read the tshark listing %s", listing);
    return 1;
  end
  problems = 0;
  decoded  = 0;
  while ($fgets(
      line, fd
  ) > 0) begin
    vp_split_tabs(line, fields);
    decoded++;
    if (fields.size() < 3 || fields[1] != "2" || fields[2] == "") begin
      $error("tshark: frame %0d of %s is not decoded as ptp version 2: %s", decoded, path, line);
      problems++;
      continue;
    end
    if (fields.size() > 3 && fields[3] != "") begin
      $error("tshark: frame %0d of %s is malformed", decoded, path);
      problems++;
    end
    for (int i = 4; i < fields.size(); i++) begin
      if (fields[i] != "" && fields[i].atoi() >= VP_TSHARK_SEVERITY_ERROR) begin
        $error("tshark: frame %0d of %s has an expert error (severity %s)", decoded, path,
               fields[i]);
        problems++;
      end
    end
  end
  $fclose(fd);
  if (decoded != frames) begin
    $error("tshark decoded %0d frames of %s, %0d were written", decoded, path, frames);
    problems++;
  end
  return problems;
endfunction
