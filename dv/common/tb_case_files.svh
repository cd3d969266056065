// -----------------------------------------------------------------------------
// tb_case_files.svh : settings and schedule files of a unit case
// -----------------------------------------------------------------------------

// ===========================================================================
// Settings and schedule
// ===========================================================================

string test_dir;
longint setting[string];
longint cycle;
longint num_cycles;
int errors;

// schedule entries, in cycle order
longint sched_cycle[$];
string sched_name[$];
longint sched_value[$];

function automatic longint get(string name, longint fallback);
  return setting.exists(name) ? setting[name] : fallback;
endfunction

task automatic read_settings();
  int     fd;
  string  name;
  longint value;
  fd = $fopen({test_dir, "/settings.txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/settings.txt", test_dir);
  while ($fscanf(fd, "%s %d", name, value) == 2) setting[name] = value;
  $fclose(fd);
endtask

task automatic read_schedule();
  int     fd;
  longint at;
  string  name;
  longint value;
  fd = $fopen({test_dir, "/schedule.txt"}, "r");
  if (fd == 0) return;
  while ($fscanf(
      fd, "%d %s %d", at, name, value
  ) == 3) begin
    sched_cycle.push_back(at);
    sched_name.push_back(name);
    sched_value.push_back(value);
  end
  $fclose(fd);
endtask

// drop the schedule entry just applied
function automatic void next_entry();
  void'(sched_cycle.pop_front());
  void'(sched_name.pop_front());
  void'(sched_value.pop_front());
endfunction
