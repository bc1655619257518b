"""Black boxes and Liberty timing stubs for the RAM wrappers, one per parameter set."""

# Wrapper ports as (name, direction, width source)
WRAPPER_PORTS = {
    "rga_ram_1rw": [
        ("clk", "input", None),
        ("ram_enable", "input", None),
        ("ram_write", "input", None),
        ("ram_addr", "input", "ADDR_WIDTH"),
        ("ram_wdata", "input", "WIDTH"),
        ("ram_rdata", "output", "WIDTH"),
    ],
    "rga_ram_1r1w": [
        ("clk", "input", None),
        ("ram_read", "input", None),
        ("ram_read_addr", "input", "ADDR_WIDTH"),
        ("ram_rdata", "output", "WIDTH"),
        ("ram_write", "input", None),
        ("ram_write_addr", "input", "ADDR_WIDTH"),
        ("ram_wdata", "input", "WIDTH"),
    ],
}

# Clock-to-output and setup of the platform's fakeram7_256x256 model, in ps
RAM_CLOCK_TO_OUTPUT = 218
RAM_SETUP = 50
RAM_PIN_CAPACITANCE = 1.0
RAM_OUTPUT_TRANSITION = 20

LIBERTY_HEADER = """library (rga_ram_stubs) {
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  pulling_resistance_unit : "1kohm";
  leakage_power_unit : "1pW";
  capacitive_load_unit (1, fF);
  nom_process : 1.0;
  nom_temperature : 100.0;
  nom_voltage : 0.63;
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 10;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_upper_threshold_pct_fall : 90;
"""


def scalar(name, value):
    return f"{name} (scalar) {{ values (\"{value}\"); }}"


def liberty_pin(port, direction, width):
    if direction == "input" and port == "clk":
        return [f"    pin (clk) {{ direction : input; clock : true; capacitance : {RAM_PIN_CAPACITANCE}; }}"]
    if direction == "input":
        arcs = [
            "      timing () { related_pin : \"clk\"; timing_type : setup_rising; "
            + scalar("rise_constraint", RAM_SETUP) + " " + scalar("fall_constraint", RAM_SETUP) + " }",
            "      timing () { related_pin : \"clk\"; timing_type : hold_rising; "
            + scalar("rise_constraint", 0) + " " + scalar("fall_constraint", 0) + " }",
        ]
        attributes = f"direction : input; capacitance : {RAM_PIN_CAPACITANCE};"
    else:
        arcs = [
            "      timing () { related_pin : \"clk\"; timing_type : rising_edge; "
            + scalar("cell_rise", RAM_CLOCK_TO_OUTPUT) + " " + scalar("cell_fall", RAM_CLOCK_TO_OUTPUT) + " "
            + scalar("rise_transition", RAM_OUTPUT_TRANSITION) + " "
            + scalar("fall_transition", RAM_OUTPUT_TRANSITION) + " }",
        ]
        attributes = "direction : output;"
    if width is None:
        return [f"    pin ({port}) {{ {attributes}"] + arcs + ["    }"]
    return [f"    bus ({port}) {{ bus_type : bus_{width}; {attributes}"] + arcs + ["    }"]


def write_stubs(parameter_sets, verilog_file, liberty_file):
    """Black box and Liberty cell for each (wrapper, depth, width, address width)."""
    bus_widths = set()
    cells = []
    with open(verilog_file, "w") as stubs:
        for wrapper, depth, width, addr_width in parameter_sets:
            name = f"{wrapper}_{depth}x{width}"
            widths = {"WIDTH": width, "ADDR_WIDTH": addr_width}
            ports = []
            pins = []
            for port, direction, source in WRAPPER_PORTS[wrapper]:
                if source is None:
                    ports.append(f"    {direction} {port}")
                    pins += liberty_pin(port, direction, None)
                else:
                    ports.append(f"    {direction} [{widths[source] - 1}:0] {port}")
                    pins += liberty_pin(port, direction, widths[source])
                    bus_widths.add(widths[source])
            stubs.write(f"(* blackbox *)\nmodule {name} (\n" + ",\n".join(ports) + "\n);\nendmodule\n\n")
            cells.append([f"  cell ({name}) {{", "    area : 0;", "    dont_use : true;"] + pins + ["  }"])

    with open(liberty_file, "w") as liberty:
        liberty.write(LIBERTY_HEADER)
        for width in sorted(bus_widths):
            liberty.write(
                f"  type (bus_{width}) {{ base_type : array; data_type : bit; bit_width : {width}; "
                f"bit_from : {width - 1}; bit_to : 0; downto : true; }}\n"
            )
        for cell in cells:
            liberty.write("\n".join(cell) + "\n")
        liberty.write("}\n")
