//! ib_trace_decode: decodes a dump of the Ibadan-CPU trace buffer with the riscv-etrace package
//! (a decoder and tracer of the RISC-V Efficient Trace specification) and checks the
//! instruction sequence it rebuilds against the core's retire log.
//!
//! Usage: ib_trace_decode PARAMS ELF TRACE RETIRE [wrap] [ended]
//!   PARAMS  encoder parameters, one `name = value` a line (dv/trace/ib_trace.params)
//!   ELF     the traced program
//!   TRACE   the buffer, oldest byte first: encapsulation packets (RISC-V unformatted trace
//!           packet encapsulation, no source ID, no timestamp) carrying te_inst payloads
//!   RETIRE  the retire log: `I <pc>` per retired instruction, `T <cause> <irq> <pc>` per trap
//!   wrap    the buffer wrapped: its first bytes may be the tail of a packet, so decoding
//!           starts at the first offset from which the whole dump decodes and matches
//!   ended   every start packet after the first must follow a support packet that ended the
//!           stretch before it (qualification ended or trace lost): for sessions in which every
//!           gap in the trace is a loss of qualification (no resynchronization, no privilege
//!           change inside the qualified code)
//!
//! Every stretch of trace between support packets that end it (qual_status "trace lost", or
//! qualification ended: tracing stopped, or the filter no longer admits the instructions) must
//! equal a contiguous run of the retire log, the stretches in order, instructions and traps
//! (cause and interrupt flag; for an exception also its EPC) alike. An `ecall` or `ebreak`
//! that the tracer reports as a retired instruction is an error: both always trap, so the trace
//! has made the decoder follow a path that did not retire. Exit status 0 when it matches, 1
//! otherwise.

use std::num::NonZeroU8;
use std::process::ExitCode;

use riscv_etrace::binary;
use riscv_etrace::config;
use riscv_etrace::instruction;
use riscv_etrace::instruction::info::Info as _;
use riscv_etrace::packet;
use riscv_etrace::packet::payload::{InstructionTrace, Payload};
use riscv_etrace::packet::sync::{QualStatus, Synchronization};
use riscv_etrace::tracer::{self, item, Tracer};

/// One record of the execution: a retired instruction or a trap.
#[derive(Clone, Copy, Debug, PartialEq, Eq)]
enum Record {
    Insn(u64),
    /// `epc`: the trapping instruction's address for an exception; none for an interrupt
    /// (the retire log gives the interrupted address, the tracer the last retired one).
    Trap {
        cause: u16,
        irq: bool,
        epc: Option<u64>,
    },
}

/// What the trace gives: the records of each stretch between losses.
struct Reconstruction {
    stretches: Vec<Vec<Record>>,
    packets: usize,
    syncs: usize,
    first_sync_at: usize, // byte offset of the first synchronization packet
}

fn nonzero(name: &str, v: u64) -> Result<NonZeroU8, String> {
    u8::try_from(v)
        .ok()
        .and_then(NonZeroU8::new)
        .ok_or(format!("parameter {name}: {v} is out of range"))
}

fn read_params(path: &str) -> Result<config::Parameters, String> {
    let text = std::fs::read_to_string(path).map_err(|e| format!("{path}: {e}"))?;
    let mut p = config::PARAMETERS;
    for (n, line) in text.lines().enumerate() {
        let line = line.trim();
        if line.is_empty() || line.starts_with('#') {
            continue;
        }
        let (name, value) = line
            .split_once('=')
            .ok_or(format!("{path}:{}: not `name = value`", n + 1))?;
        let name = name.trim();
        let v: u64 = value
            .trim()
            .parse()
            .map_err(|_| format!("{path}:{}: value is not a number", n + 1))?;
        match name {
            "iaddress_width_p" => p.iaddress_width_p = nonzero(name, v)?,
            "iaddress_lsb_p" => p.iaddress_lsb_p = v as u8,
            "ecause_width_p" => p.ecause_width_p = nonzero(name, v)?,
            "privilege_width_p" => p.privilege_width_p = nonzero(name, v)?,
            "notime_p" => p.notime_p = v != 0,
            "time_width_p" => p.time_width_p = nonzero(name, v)?,
            "nocontext_p" => p.nocontext_p = v != 0,
            "return_stack_size_p" => p.return_stack_size_p = v as u8,
            "call_counter_size_p" => p.call_counter_size_p = v as u8,
            _ => return Err(format!("{path}:{}: unknown parameter {name}", n + 1)),
        }
    }
    Ok(p)
}

fn read_retire(path: &str) -> Result<Vec<Record>, String> {
    let text = std::fs::read_to_string(path).map_err(|e| format!("{path}: {e}"))?;
    let hex = |s: Option<&str>, n: usize| -> Result<u64, String> {
        s.and_then(|s| u64::from_str_radix(s, 16).ok())
            .ok_or(format!("{path}:{n}: bad line"))
    };
    let mut out = Vec::new();
    for (i, line) in text.lines().enumerate() {
        let mut f = line.split_whitespace();
        match f.next() {
            Some("I") => out.push(Record::Insn(hex(f.next(), i + 1)?)),
            Some("T") => {
                let cause = hex(f.next(), i + 1)? as u16;
                let irq = hex(f.next(), i + 1)? != 0;
                let pc = hex(f.next(), i + 1)?;
                let epc = (!irq).then_some(pc);
                out.push(Record::Trap { cause, irq, epc });
            }
            None => {}
            _ => return Err(format!("{path}:{}: bad line", i + 1)),
        }
    }
    Ok(out)
}

/// Decodes the packets from `data` and traces them through the program.
fn reconstruct(
    params: &config::Parameters,
    elf_data: &[u8],
    data: &[u8],
    require_ended: bool,
) -> Result<Reconstruction, String> {
    let elf = elf::ElfBytes::<elf::endian::LittleEndian>::minimal_parse(elf_data)
        .map_err(|e| format!("ELF: {e:?}"))?;
    let elf: binary::elf::Elf<_, _, instruction::base::Set> =
        binary::elf::Elf::new(elf).map_err(|e| format!("ELF: {e:?}"))?;
    let mut tracer: Tracer<_> = tracer::builder()
        .with_binary(elf)
        .with_params(params)
        .build()
        .map_err(|e| format!("tracer: {e:?}"))?;
    let mut decoder = packet::builder().with_params(params).decoder(data);
    let mut rec = Reconstruction {
        stretches: vec![Vec::new()],
        packets: 0,
        syncs: 0,
        first_sync_at: 0,
    };
    let mut synced = false;
    while decoder.bytes_left() > 0 {
        let at = decoder.byte_pos();
        let pkt = decoder
            .decode_encap_packet()
            .map_err(|e| format!("byte {at}: packet: {e:?}"))?;
        let Some(normal) = pkt.into_normal() else {
            continue; // null packets: padding
        };
        let payload = normal
            .decode_payload()
            .map_err(|e| format!("byte {at}: payload: {e:?}"))?;
        rec.packets += 1;
        if std::env::var_os("IB_TRACE_DEBUG").is_some() {
            eprintln!("byte {at}: {payload}");
        }
        let Payload::InstructionTrace(te) = &payload else {
            return Err(format!("byte {at}: not an instruction trace payload"));
        };
        if let InstructionTrace::Synchronization(sync) = te {
            match sync {
                Synchronization::Start(_) | Synchronization::Trap(_) => {
                    if require_ended && synced && matches!(sync, Synchronization::Start(_)) {
                        return Err(format!(
                            "byte {at}: start packet while the stretch before it is followed: \
                             no support packet ended the qualification before it"
                        ));
                    }
                    if rec.syncs == 0 {
                        rec.first_sync_at = at;
                    }
                    synced = true;
                    rec.syncs += 1;
                }
                Synchronization::Support(s) if s.qual_status != QualStatus::NoChange => {
                    // The tracer learns of the loss or of the end of qualification (it stops
                    // following); a new stretch begins at the next synchronization packet.
                    if synced {
                        tracer
                            .process_te_inst(te)
                            .map_err(|e| format!("byte {at}: tracer rejects {te}: {e:?}"))?;
                        rec.stretches.push(Vec::new());
                    }
                    synced = false;
                    continue;
                }
                _ => {}
            }
        }
        if !synced {
            continue; // before the first synchronization nothing can be followed
        }
        tracer
            .process_te_inst(te)
            .map_err(|e| format!("byte {at}: tracer rejects {te}: {e:?}"))?;
        for i in tracer.by_ref() {
            let i = i.map_err(|e| format!("byte {at}: tracing {te}: {e:?}"))?;
            let stretch = rec.stretches.last_mut().expect("a stretch");
            if std::env::var_os("IB_TRACE_DEBUG").is_some() {
                eprintln!("  {:x} {:?}", i.pc(), i.kind());
            }
            match i.kind() {
                item::Kind::Regular(insn) => {
                    if insn.info.is_ecall_or_ebreak() {
                        return Err(format!(
                            "byte {at}: the tracer follows the ecall or ebreak at {:x} as if it \
                             retired (no trap packet for it)",
                            i.pc()
                        ));
                    }
                    stretch.push(Record::Insn(i.pc()))
                }
                item::Kind::Trap(info) => stretch.push(Record::Trap {
                    cause: info.ecause,
                    irq: info.is_interrupt(),
                    epc: (!info.is_interrupt()).then_some(i.pc()),
                }),
                item::Kind::Context(_) => {}
            }
        }
    }
    rec.stretches.retain(|s| !s.is_empty());
    if rec.syncs == 0 {
        return Err("no synchronization packet".into());
    }
    Ok(rec)
}

/// Each stretch must be a contiguous run of the retire log, in order.
fn compare(rec: &Reconstruction, retire: &[Record]) -> Result<usize, String> {
    let mut from = 0usize;
    let mut total = 0usize;
    for (k, s) in rec.stretches.iter().enumerate() {
        let found = (from..retire.len().saturating_sub(s.len() - 1))
            .find(|&j| retire[j..j + s.len()] == s[..]);
        let Some(j) = found else {
            // Report how far the best start got.
            let mut best = (0usize, 0usize);
            for j in from..retire.len() {
                let n = s.iter().zip(&retire[j..]).take_while(|(a, b)| a == b).count();
                if n > best.1 {
                    best = (j, n);
                }
            }
            let (j, n) = best;
            return Err(format!(
                "stretch {k} ({} records) is not in the retire log: the longest match starts \
                 at record {j} and ends after {n}: trace {:x?}, log {:x?}",
                s.len(),
                s.get(n),
                retire.get(j + n)
            ));
        };
        println!("stretch {k}: {} records, retire log records {j}..{}", s.len(), j + s.len());
        from = j + s.len();
        total += s.len();
    }
    Ok(total)
}

fn run(args: &[String]) -> Result<(), String> {
    if args.len() < 5 {
        return Err("usage: ib_trace_decode PARAMS ELF TRACE RETIRE [wrap] [ended]".into());
    }
    let params = read_params(&args[1])?;
    let elf_data = std::fs::read(&args[2]).map_err(|e| format!("{}: {e}", args[2]))?;
    let data = std::fs::read(&args[3]).map_err(|e| format!("{}: {e}", args[3]))?;
    let retire = read_retire(&args[4])?;
    let mut wrapped = false;
    let mut require_ended = false;
    for a in &args[5..] {
        match a.as_str() {
            "wrap" => wrapped = true,
            "ended" => require_ended = true,
            "" => {}
            _ => return Err(format!("unknown option {a}")),
        }
    }
    // A wrapped buffer starts inside a packet: the first offset that decodes and matches.
    let last_offset = if wrapped { data.len().min(32) } else { 1 };
    let mut first_error = None;
    for offset in 0..last_offset {
        let result = reconstruct(&params, &elf_data, &data[offset..], require_ended)
            .and_then(|rec| compare(&rec, &retire).map(|n| (rec, n)));
        match result {
            Ok((rec, n)) => {
                println!(
                    "decoded {} bytes from offset {offset}: {} packets, {} sync packets, {} \
                     stretches, {n} records traced and matched",
                    data.len(),
                    rec.packets,
                    rec.syncs,
                    rec.stretches.len()
                );
                // From the first synchronization packet on: what the decoder could follow.
                println!(
                    "trace_bits_per_record: {:.3}",
                    (8 * (data.len() - offset - rec.first_sync_at)) as f64 / n as f64
                );
                return Ok(());
            }
            Err(e) => {
                first_error.get_or_insert(format!("offset {offset}: {e}"));
            }
        }
    }
    Err(first_error.unwrap_or_else(|| "empty trace".into()))
}

fn main() -> ExitCode {
    let args: Vec<String> = std::env::args().collect();
    match run(&args) {
        Ok(()) => ExitCode::SUCCESS,
        Err(e) => {
            eprintln!("ib_trace_decode: FAIL: {e}");
            ExitCode::FAILURE
        }
    }
}
